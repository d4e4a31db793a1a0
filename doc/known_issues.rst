Known issues
============

Each line is a limit, a missed target, a weakness, a failing test or a step
not yet run, with its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - The whole 8-layer builds are synthesized by units, not flat
     - ``make synth SYNTH_BUILD=LAYERS_MAX=8`` ran out of the build machine's 23 GB four times, flat at 19.6 GB and with parts kept whole at 17.3, 15.4 and 12.3 GB, beside other jobs. ``make synth-stitched`` synthesizes each unit alone, the search lanes by level elements and sorters as they are laid out, and times the stitched netlist whole, with every path between units, in at most 5.5 GB a run (``tools/README.rst``). The 8-layer build (5,310,060 cells) and the 8-layer 1024-QAM build (6,545,971 cells) meet 2.5 ns by their units' layout estimates, with 0 and 1 ps to spare, and their latest paths between units have +441 and +556 ps (README.rst, Synthesis). That timing takes the clock as ideal, the pin loads alone and a tree of buffers on every net of more than 16 loads, and reduces the level elements, sorters, QR unit and rotation unit to the logic at their ports, so it is no layout estimate of the whole. The stitched default build is 4.2% larger than the flat one, because no logic is removed across a unit's ports, so the 8-layer figures are larger than a flat run would give. Every run shared the machine with other jobs, and a run with nothing else running was not made
   * - The flat 8-layer 1024-QAM search lane misses 2.5 ns by 253 ps
     - ``make synth TOP=anp_search_lane SYNTH_BUILD="LAYERS_MAX=8 QAM1024=1"`` gives 2.9 million cells and misses the clock by 253 ps by the layout estimate, on the grid-bias product of level 2 (``mul_beta`` to ``grid_bias``), which that estimate times with the wires of a die of the whole lane. Synthesized by units as the lane is laid out (``make synth-stitched TOP=anp_search_lane SYNTH_BUILD="LAYERS_MAX=8 QAM1024=1"``), every element and sorter meets the clock, level 2's element with 30 ps on the same product, and the latest path between units has +1,192 ps with pin loads alone, so the figure by units stands and no RTL change was made (README.rst, Synthesis). The product lies inside one element, and the lane is laid out element by element
   * - The whole 8-layer build is not laid out
     - Its units are laid out one by one (README.rst, Layouts), as the default build's are, and the paths between units are covered by the port constraints of each unit and timed in synthesis by ``make synth-stitched`` (row above). No reduced top of the 8-layer build was laid out
   * - The default build's register map differs from release 1.0 in bits that release 1.0 did not store
     - CFG0 bit 3 (the top bit of LAYERS), CFG3 bits 4 to 7 (Q1024 of layers 4 to 7) and CFG4 at 0x034 are stored and decoded in every build, as the specification requires, so they read back what was written, and 0x034 no longer answers with ``pslverr``. A release 1.0 register sequence with those bits at zero configures the same jobs (``regs_release``, ``top_release_regs``). The register file synthesized alone is 4.5% larger than on the release commit (417.2 against 399.4 um2), 13 register bits of them from this option; the whole default build stays 0.02% above release 1.0
   * - The aligned-column channel of the 8-layer cases is correlated, not aligned
     - Columns 1 to 7 of ``top_l8_correlated`` and ``top_l8_q1024_correlated`` are turned by -45 degrees against column 0 with a correlation of 0.9, not 1, because exactly aligned columns make the noise-free channel rank one, where no detector finds the sent vector. The case writer stops unless the first rotated sample needs 23 bits (24 with 1024-QAM), the model and a floating-point detector both decide the sent vectors, and the search with one bit fewer misses them
   * - A job after a job of larger K waits for the lanes to drain
     - A vector whose K is below the previous vector's waits until its lane is empty (Arnprior-MIMO microarchitecture, Dispatch), which the interface specification does not state. ``top_review_k32_to_k16`` (a K=32 job, then a K=16 job of 4x8 64-QAM) measures 420 to 436 cycles on the first six K=16 vectors and fails. The rule predates the a-priori input option and every beat matches the model (design review case 37). One vector ahead is enough: ``top_review_prior_one_re_k32_to_k16`` (a 1-RE prior job at K=32, then a 96-RE prior job at K=16 of 4x8 256-QAM, both banks READY) measures 254 cycles on the K=16 job and fails
   * - The sample stage of ``top_small`` is refused by the unit-by-unit check
     - The stage's ``out_behind`` output is constant zero in a build without the a-priori input option, and the routed netlist leaves the pin unconnected where the rotation unit's ``samp_rot_behind`` input has a net without a driver. The unread-input list frees the input side but cannot hold the unconnected output, so ``make equiv-top_small`` refuses that part (README.rst, Netlist checks). The same stage is proved in ``top_small_prior``, where the output is live. A change to the unit-check script or a constant driver kept by the router would close it
   * - ``make formal-cover`` fails on the reorder cover
     - ``reorder.cover`` does not reach ``c_slow_watch`` within the task's depth of 40, on the current RTL and on the RTL before the 64-entry result buffers alike. The cover tasks are outside ``make formal``, whose proofs pass, and the depth was not raised
   * - Release checks of the current RTL run beside other jobs
     - On the current RTL (commit 9eb84c2) ``make lint-unread-full`` is clean, and of ``make formal-slow`` ``rank.prove_each`` passes. ``sorter.prove_prior_c4`` was still in its base case at step 14 after 3 hours 15 minutes beside the layouts when the runs were stopped; it passed in 2 hours 45 minutes on commit 6407139, whose sorter RTL is the current one. ``make mutants-equiv`` was started and stopped unfinished; m63, the row of the rotation unit, whose RTL is the only RTL that changed since commit 6407139, was run alone (``python3 dv/mutants/mutants.py equiv m63``) and is proved in every build it lists. On commit 6407139 every other row was proved, m50 but for the element tasks listed under "m50 is proved in part in the a-priori input builds with 1024-QAM or 8 layers". ``make coverage-full`` passes on the current RTL with the same figures as on commit 6407139, run in four parts with ``dv/coverage/coverage.py --only`` and merged with ``--report-only`` (README.rst, Running the tests)
   * - The search lane's own logic in ``top_small_prior`` differs at input bits that the level element does not read
     - ``make equiv-top_small_prior`` on the layout of commit 9eb84c2, and again on the current layout, which repeats its cells and slacks, finds the search lane's own logic, with the level elements and sorters as boxes, not equivalent at ``g_level[4].u_level_pe.lane_pe_ctx[446]`` (and at bit 442 once that bit is held). The router's repair moved the seven loads of an inverter's output net onto a new buffered net and left the kept port of level element 4 on the old net, which now carries the complement. Level 4 reads no bit of ``lane_pe_ctx`` from 507 to 433 (``make lint-unread-full``), so no output changes, and a hand-made copy of the check that holds each element's unread prior half at zero proves the part equal with all 13,820 points compared; the synthesized netlist's part proves equal as it stands. The check frees only bits that the routed netlist leaves without a driver, so the make target fails. The same repair could reach a bit that is read in another layout; the part was proved on the layout of commit 6407139. The rotation multiplier (1,196 s), QR column steps 0 to 2 and the eight level elements gave no answer in the time given beside other runs (README.rst, Netlist checks)
   * - The issue interval check allows one gap of the measured window
     - A window that starts and ends on arbitrary acceptances is off by up to one gap, so the testbench fails a case only when its mean interval exceeds the limit by more than the largest gap over the number of gaps (``doc/verification.rst``, Top-level tests). Where acceptances alternate between gaps of 2 and 6 cycles (``top_throughput``, ``top_prior_throughput``) the exact mean lies a few thousandths above or below 4 depending on where the window falls. The allowance is 0.01 to 0.07 cycles in the rate cases, so a lane that is slower by less than that, or a case with one long gap at a job change, is not caught by the interval alone
   * - The per-landing coverage counts the default build only
     - To bring ``.ci/run`` back to about 30 minutes on 8 cores and under 100 on two, its coverage step (``make coverage``) counts only the tests of the default build. The lines and branches that only the 1024-QAM, 8-layer and other builds elaborate are counted by ``make coverage-full`` alone, which runs outside ``.ci/run`` and must pass before every landing that changes the RTL. Every test still runs in the simulator in ``.ci/run``. The run took 24 minutes on 8 cores and 50 on two (``doc/verification.rst``, Checks in the per-landing run)
   * - Below BER 1e-3 the 1024-QAM error rate still falls more slowly than that of floating point
     - ``make accuracy-1024`` meets the 0.3 dB target with 0.17 dB at K=16, 0.06 dB at K=32 and 0.03 dB with QPSK layers (``README.rst``, Measured results), and the K=16 curve alone on the random stream of ``--seed 4`` gave 0.14 dB. Below 1e-3 the model still parts from the floating-point K-best at K=16 (3.45e-4 against 1.94e-4 at 47 dB, where it gave 4.96e-4 before t of the column steps had its two extra bits), so the loss at a lower target rate would be larger. The rest comes from the precision of the working matrix and q in the column steps: with the experiment ``--column-step-bits 2,2,2`` the K=16 losses were 0.03 and 0.09 dB on the two streams (``dv/model/README.rst``), at the cost of wider multipliers, accumulators and row RAMs
   * - ``model_llr_1024`` fails
     - At 45 dB, 131 of 28,557, 218 of 33,752, 31 of 22,972 and 3,195 of 15,535 unclipped LLRs are outside 1.5 natural units plus 1% of floating-point max-log (4x4 1024-QAM at K=16 and 32, 4x8 at K=16, 4x4 with two QPSK layers at K=16), in 25, 38, 20 and 1,116 of the 2,000 vectors of each case, and the largest errors are 4.2, 6.7, 7.9 and 18.5 natural units. Before t of the column steps had its two extra bits, the counts were 476, 616, 45 and 4,714. With ``--float-column-steps`` they are 2, 6, 27 and 2,779, and with the experiment ``--column-step-bits 2,2,2`` (two more bits in the working matrix and in q as well) 17, 43, 23 and 2,695, so on 4x4 channels the rest comes from the column steps' precision, mostly that of the working matrix and q. In the job with QPSK layers the exponent follows the QPSK columns, whose normalization constant is 18.5 times that of 1024-QAM, so q and R of the 1024-QAM columns keep about four bits fewer, and those deviations remain with floating-point column steps
   * - The QR unit of the 1024-QAM build synthesized alone misses 2.5 ns by 10 ps
     - ``make synth TOP=anp_qr SYNTH_BUILD=QAM1024=1`` misses the clock by 10 ps by the layout estimate, on the sum stage of a column step (``prod_keep_q`` to ``sum_re_q``), whose logic the 1024-QAM option did not change. On the RTL before the default build's column steps took back the release's state it met the clock with 3 ps. Two attempts were made on the sum stage. A late select of the rounding constant missed by 14 ps. Masks of the keep flag in place of the select met the unit alone with 60 ps to spare, but the whole 1024-QAM build then missed by 38 ps, on a level element's path (``stage_params`` to ``mul_minus_rho_odd``) that the change does not touch, so it was taken out. The whole default build meets the clock (``make synth``, 24 ps), the whole 1024-QAM build misses it by 7 ps on a level element's path (row below), and the 1024-QAM column step layouts meet setup at WC (README.rst, Layouts)
   * - The whole 1024-QAM build misses 2.5 ns by 7 ps by the layout estimate
     - ``make synth SYNTH_BUILD=QAM1024=1`` on the current RTL gives -7 ps on level 1's element in the second lane (``stage_params`` to ``mul_minus_rho_odd``), a path whose RTL did not change; the previous run, on commit 580b7e6, gave +35 ps, and the rotation unit's rewrite since then maps the same logic of that build to a different netlist. One run was made on this RTL and no change was tried. The 1024-QAM level element layouts pass setup at WC (README.rst, Layouts), so the miss is one of the flat estimate
   * - The synthesis margins are a few tens of ps and move between commits
     - ``make synth`` meets 2.5 ns with 24 ps to spare on the current RTL (39 ps on the release commit), the a-priori input build with 36 ps and the one-lane build with 5 ps. The QR unit alone keeps 44 ps in the default build and the search lane alone 10 ps in the default build and 42 ps in the 1024-QAM build. The estimate of these paths moves by tens of ps with changes elsewhere in the design: a change of the QR column steps' sum stage moved the whole 1024-QAM build's estimate from +40 to -38 ps on a path in a level element, and the rotation unit's rewrite moved it from +35 to -7 ps on the same kind of path. The 1024-QAM column steps synthesized alone (``make synth TOP=anp_qr_step SYNTH_BUILD="STEP=0 QAM1024=1"``, and ``STEP=3``) missed the clock by 4 and 7 ps at their ports' input delays, and their layouts meet setup at WC
   * - The default build's units differ from release 1.0 by the layout of their ports
     - ``make synth`` of the default build gives 424,856 um2 and 309,926 registers against 425,046 um2 and 309,922 on the release commit. Synthesized alone, every unit keeps the release's registers except the register file (CFG3 and BUILD1, which the specification decodes in every build), the QR scaling stage (the weak-matrix mark) and the search lane (one bit fewer), and the QR column steps give the release's netlists. The other units differ by a few tenths of a percent in cells and area (README.rst, Default build against release 1.0) because the package types carry the 1024-QAM fields at full width in every build. In the default build those bits are zero or sign copies and the units that receive them do not read them, but the fields sit at other bit positions. Sizing those types by build would take parameterized ports through every unit and was not done. The default matrix store layout (``make pnr-matrix_store_full``) has 48,384 cells against 44,463 on the release commit at almost the same area, from the tap and end cells of another placement of its macros (README.rst, Layouts), so its cell count and hold slack move with any change of the store's netlist
   * - The routed level elements of the 1024-QAM build are proved only against their synthesized netlists
     - The layouts ``level_pe_top_q1024``, ``level_pe_cancel_q1024`` and ``level_pe_imag_q1024`` pass at WC and BC. On the current layouts (52,461, 68,215 and 56,679 cells) the first step proves each routed netlist equal to its synthesized netlist in 9 to 10 s, and the second step, without the reset and register settings below, gave no answer in 1,200 s with two threads. On their earlier layouts (52,116, 68,162 and 56,295 cells) the first step of ``make equiv-two-step-NAME`` proved each routed netlist equal to the layout's synthesized netlist, register by register, in 4 to 8 s, and the second step, that netlist against the RTL, gave no answer. It was run one layout at a time with 3,600 s and 6 GB, from the reset, with the RTL registers that the reset leaves unset taking values picked after the reset (``EQUIV_UNSET_REGISTERS``, ``tools/README.rst``). Because the element's reset sets only its 6 to 9 stage valid bits, even a pass would claim less than a start in any state. None compared a compare point. The top and cancelling levels reached the end of the budget (3,596 and 3,590 s, peaks of 3.7 and 3.3 GB), and the imaginary level ended after 3,495 s (3.5 GB) with no proof, because the checker could not write its certificate (its merges had closed a loop). Other work loaded the same cores (a load of 24 to 80 on 8 cores during the first two, 3 to 24 during the third). On the RTL before the current one, ``make equiv-NAME`` gave no answer in 3,600 and 5,400 s, the second step with the reset but without the setting found no relation between the registers in 1,000 and 2,400 s, and with the setting the top level was proved in 816 s. The RTL holds 9,621, 9,599 and 7,647 register bits where the netlists hold 6,250, 8,805 and 6,626. The default elements, with about 30,000 instances, are proved by ``make equiv-NAME`` in about 140 s. Next steps: the second step on a machine with nothing else running, or hints that name the registers synthesis removed
   * - The routed imaginary level element of the 8-layer 1024-QAM build is not proved
     - ``make equiv-level_pe_imag_q1024_l8`` on the current layout (57,900 instances) gave no answer in its budget of 3,600 s with one, two, three and four threads (3,588 to 3,593 s, peaks of 2.3 to 3.6 GB), the last two side by side with little else running. The other two 1024-QAM elements of that build were proved with four threads in 412 and 308 s, and the same element without 1024-QAM (``level_pe_imag_l8``) in 171 s with one thread. Next step: a longer budget, or the two-step check with hints that name the registers synthesis removed
   * - The proof of mutant m50 starts the lane's own registers from zero
     - ``make mutants-equiv`` proves m50 equivalent in every build, but the registers that its two miters model (those of the search lane itself and of the imaginary level elements) start from zero in both copies, because the merge and the signal correspondence that close the proofs need a common start value. A common start state other than zero is covered only for the cut FIFOs, sorters and real level elements (``doc/verification.rst``, Mutants). A whole-lane proof at KMAX 4 did not finish partitioning in 13 minutes
   * - Group sizes 1 to 3 at 3,276 subcarriers are refused
     - They need 3,276, 1,638 or 1,092 groups, more than the 1,024 entries of a bank. The requirements fix both numbers, so such a commit is refused with a COMMIT_ERR reason
   * - The build with 65,536 groups a bank is not synthesized
     - It passes lint and elaboration and runs ``top_build_limits_groups_max`` in the simulator. Its matrix store is 64 times that of the default build, about 3,600 macros, so no synthesis or layout was tried
   * - The top and the search lane are laid out at a reduced size or by parts
     - The top is laid out at ``NUM_LANES=1 KMAX=4 GROUPS_PER_BANK=64`` (``top_small`` and ``top_small_prior``), which still synthesizes to 735,867 cells with its unit boundaries kept (``make pnr-synth-top_small``) because the QR unit does not shrink with the build. The search lane (742,886 cells, ``make synth TOP=anp_search_lane``) is laid out by its level elements and sorters, and whole only at KMAX 4 inside the reduced tops. The QR unit is laid out whole in the default and a-priori input builds, and by its scaling stage and first and last column steps in the default, 1024-QAM and 8-layer builds. The default build as a whole has not been laid out (README.rst, Layouts)
   * - The pins of five layouts fill over 90% of the positions on their die edges
     - Pin placement (``3_2_place_iop.log``) puts 9,408 pins on 9,424 positions in ``dispatch`` (99.8%), 9,600 on 10,204 in ``dispatch_q1024``, 4,646 on 5,056 in ``qr_step0``, 4,654 on 5,132 in ``qr_step0_q1024`` and 11,264 on 12,216 in ``qr_step0_l8``, and ``qr_step3`` and ``qr_step3_q1024`` fill 84% and 83%. Each passes, but a few more ports would stop it at pin placement, as they stopped ``dispatch_l8`` before its die was grown. ``dispatch_l8``, whose 40 macros now set its die, puts its 10,176 pins on 16,488 positions (62%). The settings that ``dispatch_l8`` and ``rotate_l8`` take (pins on M4 and M6 and on M5 and M7) would add positions; they were not tried on these layouts, which pass as they are
   * - The routed netlists of the reduced tops are proved only in parts
     - ``make equiv-top_small`` on the release layout proves the top's own logic, every unit instance outside the QR unit, the rotation unit and the search lane, the own logic of those three, the QR unit's second column step and the sorters that ran, with the unread input bits of ``lint/unread_inputs.txt`` that the router cuts left uncompared (``tools/README.rst``). Column steps 0, 2 and 3 of the QR unit gave no answer in about 900 s, level elements 0 to 2 in 891 to 1,196 s (one or two threads, 3 to 4 GB), and the whole rotation unit in 1,195 s; the unit layouts of the same modules are proved in 80 to 239 s on the current layouts, with the stages of their own synthesis as hints, which the top's flat stages cannot give. The QR scaling stage, the rotation multiplier and level elements 3 to 5 were still running when the runs were stopped, and levels 6 and 7 and sorters 5 to 7 were not reached. On the final RTL the layouts of both reduced tops are checked again with shorter budgets, and their level elements give no answer as before (README.rst, Netlist checks, which lists every part). The first layouts of the final RTL left constant outputs of the matrix store and the search lane without a driver, which the check of the top's own logic refused; the reduced tops are now laid out without the floorplan's tie fanout repair, and the own logic of both tops is proved. In ``top_small`` the check of the search lane's own logic is refused for the narrow flag at level element 5's input, which that element's netlist does not read and the routed netlist leaves without a source, while its RTL reads it at every level, so the unread-input list cannot name it. Tried before: the flat check (no answer in 45 minutes and 10 GB), and unit checks without the reset. Next steps: hints from a synthesis of each kept module on its own, or more time and threads a part
   * - The synthesized netlist of the reduced top is not proved on the release RTL
     - ``make gate-equiv`` proves a separately synthesized netlist of the reduced top unit by unit. It was last run on an earlier RTL, where the level elements and most sorters gave no answer or were not reached. On the release RTL the routed netlist of ``top_small`` is proved instead (see the row above), and ``make gate-test`` runs on the netlist that the layout started from
   * - The gate-level test runs reduced builds, one case each and no delays
     - The default build, 1.8 million cells after ``make synth``, has not been tried in the simulator at gate level. ``make gate-test`` runs case ``k1`` on the reduced build of the ``top_small`` layout, and ``prior_basic`` and ``prior_k1`` on that of ``top_small_prior`` (``GATE_LAYOUT=top_small_prior``), with cell models that have no delays
   * - The simulation forms of the reorder and configuration proofs are not part of the coverage merge
     - ``formal_sim_reorder``, ``formal_sim_reorder_small`` and ``formal_sim_config`` pass in the simulator (``make test``), but Verilator refuses two constructs of their checkers (a property local variable across a variable delay, and ``$past`` with a clock argument), so the coverage run lists them as not built and leaves them out. The units they exercise are counted through their own unit tests and the top-level cases
   * - The fill-side configuration proof names internal registers of the ingest
     - Its invariants relate the ingest's group and beat counters, its padding and slot-change state and the beat and bank fields of its output skid to the bank counts, so a change to the ingest's job state or output register can need new invariants before ``config.prove_fill`` closes again
   * - Latency is measured in the throughput cases and the late-channel cases only (``top_throughput*``, ``top_latency_late_channel``, ``top_q1024_throughput*``, ``top_q1024_latency_late_channel``)
     - The model's expected files do not tie an output beat to the sample beat it came from, so cases that drop samples or add pad REs are not measured
   * - The QR saturation clamps and the rotation shift clamps are not reached from the ports
     - The exponent bounds every column norm, so the 18-bit and 16-bit clamps of the QR unit and the clamp of -q.im in its column steps do not act for any input, and the coverage run shows their arms and the rotation shift clamps as not taken
   * - Coverage runs start from zero state
     - Verilator starts every variable at zero, so the random start state of the simulation runs is not part of the coverage figures
   * - ML equality at K=32 is checked on the model's vectors, not on the top-level case's
     - ``top_ml_k32`` checks the RTL bit for bit against the model on 2x2 QPSK and 16-QAM at K=32, and ``model_independent`` checks the model against exhaustive ML on 14,000 other vectors. The top-level case's own vectors are not searched exhaustively
   * - Output of the jobs cut by a top-level reset is checked as a prefix only
     - The model cannot say which beats in flight leave before a reset, so the ``top_reset_*`` cases check the beats that leave before it against the model's stream for that traffic and do not require the rest. The statistics of the cut jobs are never read. Every job started after the reset is checked bit for bit
   * - The state inside the block at a top-level reset is inferred from the ports
     - ``top_reset_chan`` takes the QR unit as busy because a group ended within the last 32 cycles, and ``top_reset_samp`` takes the lanes as full because ``s_samp`` was refused for 32 cycles behind a held ``m_out``. A change of latency or buffering could move those states without a failure. The ``top_reset_access_qr``, ``top_reset_access_chan_stage`` and ``top_reset_access_enable_held`` cases derive their states from rules of the interface specification (a first sample refused until its bank is READY, an ``s_chan`` refusal with ENABLE and CONFIGURED set, beats taken after a clear of ENABLE) and fail when the state is not met. Those rules bound the state without placing it. The testbench does not look inside the block, so it cannot tell whether the last group of ``top_reset_access_qr`` is in the channel ingest or in the QR unit
   * - An APB transfer cut by a top-level reset in traffic is tested in four states of the block
     - ``top_reset_access_traffic`` cuts accesses while both lanes hold vectors behind a held ``m_out``, ``top_reset_access_qr`` while a job's last group is past the ``s_chan`` stage and not yet in the store, ``top_reset_access_chan_stage`` while two beats wait in the full ``s_chan`` stage for a bank, and ``top_reset_access_enable_held`` while a beat waits in each input stage after a clear of ENABLE. No case cuts an access at a job start, while a pad RE is issued or while a statistics entry is pushed. The output of the jobs cut is checked as a prefix only, as in the other ``top_reset_*`` cases
   * - Outputs are checked at one time step after ``rst_n`` falls and at clock edges
     - The simulation has no delays, so the check after assertion shows that the reset path is asynchronous but says nothing about its delay
   * - The rotation unit synthesized alone meets 2.5 ns with 2 ps to spare
     - ``make pnr-synth-rotate`` (the layout's own synthesis of ``anp_rotate``) meets the clock with 2 ps to spare by the layout estimate on the current RTL, and missed it by 5 ps on the release RTL, from the input port ``store_rot_rd_entry`` at its 750 ps input delay to the first multiplier stage. That port is a register of the matrix store in the block, the rotation layout meets setup with 131.2 ps to spare at WC, and every full build meets the clock
   * - The search lane synthesized alone meets 2.5 ns with no room, and its figure moves between commits
     - On the current RTL the default lane keeps 10 ps and the 1024-QAM lane 42 ps (``make synth TOP=anp_search_lane``, with ``SYNTH_BUILD=QAM1024=1``), and the a-priori input lane 1 ps (``SYNTH_BUILD=PRIOR_INPUT=1``), on the grid-bias product of level 7 that the default build shares. On the release commit ``make synth TOP=anp_search_lane`` meets the clock with 0 ps to spare and ``SYNTH_BUILD=QAM256=0`` with 15 ps, both on the product ``w = v0 * r`` of a level element. On the commit before the unit boundaries were narrowed the same product logic left the no-256-QAM lane 137 ps short and the default lane with 8 ps to spare, so the lane's estimate moves by more than 100 ps with changes elsewhere in the lane. Four attempts were made on that product: the square of the child error split into three parts (the latest path moved to the output stage, 95 ps short), the two clamps merged (the path moved to the multiply), copies of ``r_diag`` marked ``keep`` for the two products (222 ps short, from the copy to ``mul_w``), and radix-4 digits of ``r_diag`` coded a stage early into a register that feeds only the products (114 ps short, but the default lane then missed by 57 ps, so it was taken out). Register copies of ``mul_w`` made the multiply into the copies the latest path. The full builds hold the same lanes and meet the clock, and the level elements laid out alone meet it with over 230 ps at WC. A product split over two stages would add a cycle to every level, which the lane's 156-cycle budget has no room for
   * - The equivalent mutants are proved in chosen builds and at chosen levels
     - ``make mutants-equiv`` proves every row marked equivalent on the current RTL in the default, 1024-QAM, ``LAYERS_MAX=8`` and 8-layer 1024-QAM builds that hold its line, the rows of the LLR generator and the level element also in those of the four builds with ``PRIOR_INPUT=1`` that hold their lines, and m50 also in the three builds without 256-QAM. The builds with 4-bit LLRs or hard output only, and those without 256-QAM for the other rows, were not run. m05, m43 to m45, m50, m58, m59 and m62 are proved at the levels that ``doc/verification.rst`` (Mutants) lists, not at every level of the lane
   * - Every build has the ``s_prior`` ports
     - SystemVerilog has no optional ports, so the top carries ``s_prior_tdata``, ``s_prior_tuser``, ``s_prior_tlast``, ``s_prior_tvalid`` and ``s_prior_tready`` in every build. A build without ``PRIOR_INPUT`` never reads the inputs and holds ``s_prior_tready`` low (``top_prior_refused`` and ``top_prior_refused_q1024`` toggle ``s_prior_tvalid`` at random and fail on a high ``s_prior_tready``), and its integration ties ``s_prior_tvalid`` low. IRQ_ENABLE bit 7 (the PRIOR_FRAME enable) and COMMIT_ERR bit 10 are stored in every build, as the specification decodes them in every build, so writing all ones to IRQ_ENABLE reads back 0xFF where the build before the option read 0x7F. IRQ_STATUS bit 7 never sets in a build without the option, so ``irq`` is unchanged. Every other port, register field, cycle count and result of the default build is that of the build before the option
   * - A prior job with zero priors is not bit-exact to the same job without priors
     - The architecture's list of cases calls the two equal. Under the specification a prior job takes its PED unit from the prior weight (one code is 4 to 8 PED LSB), whatever its codes, and a counter-hypothesis at PED 0xFFFF gives the clip, so its LLRs differ from those of the job without priors by the PED quantization. ``top_prior_zero`` checks both jobs bit for bit against the model and prints the difference, 18, 0 and 4 LLRs in its three jobs of 8 REs and no hard bit. ``top_prior_zero_equal`` expects each prior job to give the beats of its twin without priors and fails, which ``dv/known_failing.txt`` lists: 29 LLRs in 17 of the 32 beats of its prior jobs are one code off, and no hard bit, flag or statistics read differs. Jobs with PRIOR_EN = 0 in the prior build are bit-exact to the build without the option, at the default size (``top_prior_mixed_k32_same``, ``top_prior_back_to_back_same``) and with 1024-QAM or 8 layers (``top_prior_q1024_same``, ``top_prior_l8_same``)
   * - A small LLR_SCALE gives a prior job a coarse metric
     - One code is worth 4 to 8 PED LSB, so a natural unit is LLR_SCALE/4 to LLR_SCALE/2 PED LSB, which is coarser than 4 PED LSB for LLR_SCALE below 16. ``make accuracy-prior`` measured LLR_SCALE 16 only. At LLR_SCALE 16 the gap in extrinsic mutual information to floating point reaches 0.0107 bit at 12 dB below the BER-1e-3 point (16-QAM, I_A 0.9), and a diagnosis run at LLR_SCALE 64 gave 0.0021 bit
   * - The zero-channel case gives extrinsic LLRs near 0 only where the list holds a counter-hypothesis
     - With a zero channel the metric is the priors alone, and a bit whose flip is not in the final list has no counter-hypothesis and gets LLR_CLIP, as the specification says. ``top_prior_zero_channel`` requires LLRs within one code of 0 only in jobs whose list holds every candidate
   * - The sorter of the a-priori input build with 4 children a parent is proved in parts
     - ``sorter.prove_prior`` (2 children a parent) passes in ``make formal``, and ``rank.prove`` proves the rank sort alone at the 8 entries of 4 children a parent over every input (``make formal``, 58 s; ``doc/verification.rst``, Proof of the rank sort). The whole sorter at 4 children a parent, ``sorter.prove_prior_c4`` (``make formal-slow``), has not finished: a run stopped by its budget of 2 hours had passed steps 0 to 14 of its 16-step base case, on one core shared with other runs, and its induction step did not start. The merge of the ranked block with the fed-back list is proved at 2 children a parent only, and the rank sort's checker assertions run in every sorter and lane test
   * - m50 is proved in part in the a-priori input builds with 1024-QAM or 8 layers
     - m63 is proved in all four a-priori input builds, and m50 in the a-priori input build (lane miter and imaginary levels 1, 3, 5 and 7). In the prior 1024-QAM, prior 8-layer and prior 8-layer 1024-QAM builds m50's lane miter is proved, and of its element proofs only level 3 of the prior 1024-QAM build: the others gave no answer (level 1 after 2 hours 32 minutes and 22 minutes on an earlier RTL, levels 1 and 5 of the prior 1024-QAM build after 46 minutes on the current one) or were not reached, because the two element copies are not merged before the proof in a prior build. ``make mutants-equiv`` reports those element tasks as not proved (``doc/verification.rst``, Mutants)
