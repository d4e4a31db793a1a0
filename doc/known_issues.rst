Known issues
============

Each line is a limit, a missed target, a weakness, a failing test or a step
not yet run, with its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Group sizes 1 to 3 at 3,276 subcarriers are refused
     - They need 3,276, 1,638 or 1,092 groups, more than the 1,024 entries of a bank. The requirements fix both numbers, so such a commit is refused with a COMMIT_ERR reason
   * - The build with 65,536 groups a bank is not synthesized
     - It passes lint and elaboration and runs ``top_build_limits_groups_max`` in the simulator. Its matrix store is 64 times that of the default build, about 3,600 macros, so no synthesis or layout was tried
   * - The QR unit and the top are laid out at a reduced size
     - The full QR unit (216,307 cells) is laid out as its scaling stage and its first and last column steps. The top is laid out at ``NUM_LANES=1 KMAX=4 GROUPS_PER_BANK=64`` (``top_small``), which still synthesizes to 718,921 cells with its unit boundaries kept (``make pnr-synth-top_small``) because the QR unit does not shrink with the build. The default build as a whole has not been laid out
   * - The routed netlist of the reduced top is proved only in parts
     - ``make equiv-top_small`` on the ``top_small`` layout (earlier RTL) proves 10 of the 13 unit instances whole and the own logic of the rotation unit. The whole rotation unit and its multiplier gave no answer in about 1,200 s at 3 GB, and level elements 2 and 3 in 900 s. The top's own logic, the own logic of the QR unit and of the search lane and the other level elements and sorters that ran are refused (exit 3), because the layout leaves module inputs that no cell reads undriven and cuts the net from the neighbour's output (60 bits of ``lane_llr_entry`` between the search lane and the LLR generator, for example, see ``tools/README.rst``). Skipping the floorplan's dead-logic removal fixed the outputs whose driving logic had been removed, but not these nets. Tried before: the flat check (no answer in 45 minutes and 10 GB), and unit checks without the reset (no relation between the registers of a level element). Since then the RTL carries only the read fields at the lane's outputs, the level inputs and the channel framing (Arnprior-MIMO microarchitecture, Unit boundaries), and the inputs that stay partly unread (the level context slice, the QR step results, the store's group bits in ``top_small``) are listed in ``lint/unread_inputs.txt``. The layout and its check have not been rerun on that RTL. The next step is to rerun them, and to drop the listed pins from both designs in the unit checks. ``README.rst`` (Netlist checks) lists every part, including those not reached in the time given to the runs
   * - The synthesized netlist of the reduced top is proved only in parts
     - ``make gate-equiv`` (``EQUIV_SPLIT="anp_qr anp_search_lane"``) proves the top's own logic and ten unit instances whole on the earlier and on the current RTL. The rotation unit is proved whole on the earlier RTL (273 s) and by its own logic and multiplier on the current RTL, where the whole unit gave no answer in 594 s at 3 GB. The QR unit and the search lane gave no answer whole (900 s at 2 GB) and are split. The own logic of both, the QR scaling stage, every column step but step 0 on the earlier RTL (no answer in 593 s) and the first sorter are proved. The first level element gave no answer in 603 s, and the other level elements and sorters were not reached in the time given to the runs. The stages that synthesis writes describe the whole design flat, so the unit checks run without hints, and the products of the column steps and level elements need more time or memory than these runs had
   * - The reduced top has not been laid out with the port clock, and its routed netlist on the current RTL is not checked
     - With the ports timed from the ideal clock, ``make pnr-top_small`` on the current RTL routed with no DRC violation and no unrouted net and met hold at both corners and setup at BC, but missed setup at WC by 5.6 ps from the input port ``pstrb`` to ``commit_err_q`` of the register file. That path was padded with some of the 17,221 hold buffers that the input port paths needed, because the capturing registers sit 360 to 380 ps down the tree. The ports are now timed from a virtual clock that takes the tree's median latency (``README.rst``, Port timing), and the trial layouts of ``regs`` and ``chan_ingest_frame`` needed no hold buffers with it, but the reduced top has not been laid out with it. ``make equiv-top_small`` and ``make gate-test-routed`` have not been run on the current RTL. On the current RTL the hierarchical synthesis of ``top_small`` gives 718,921 cells with 37 ps to spare, ``make gate-test`` passes and ``make gate-equiv`` proves the parts listed above. The layout of the earlier RTL passed
   * - The gate-level test runs a reduced build, one case and no delays
     - The default build, 1.8 million cells after ``make synth``, has not been tried in the simulator at gate level. ``make gate-test`` runs case ``k1`` on the reduced build of the ``top_small`` layout with cell models that have no delays
   * - The simulation forms of the reorder and configuration proofs are not part of the coverage merge
     - ``formal_sim_reorder``, ``formal_sim_reorder_small`` and ``formal_sim_config`` pass in the simulator (``make test``), but Verilator refuses two constructs of their checkers (a property local variable across a variable delay, and ``$past`` with a clock argument), so the coverage run lists them as not built and leaves them out. The units they exercise are counted through their own unit tests and the top-level cases
   * - The fill-side configuration proof names internal registers of the ingest
     - Its invariants relate the ingest's group and beat counters, its padding and slot-change state and the beat and bank fields of its output skid to the bank counts, so a change to the ingest's job state or output register can need new invariants before ``config.prove_fill`` closes again
   * - Latency is measured in the throughput cases and ``top_latency_late_channel`` only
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
   * - The 4-bit LLR build misses 2.5 ns in synthesis by 6 ps
     - ``make synth SYNTH_BUILD=LLR_W=4`` misses the clock by 6 ps by the layout estimate, at medium effort on the current RTL (88 ps on the earlier RTL). The latest path runs in the last column step of the QR unit, from the accumulate flag ``prod_keep_q`` through the select of the accumulator base and a three-operand add to ``sum_im_q``. On the earlier RTL it ran from the pass register ``prod_pass2_q``, which also chose the signs of the products, and the default and no-256-QAM builds ended on that path with 19 and 35 ps to spare. Those two builds have not been synthesized on the current RTL. Two attempts on this build were made, both in the level element, whose threshold compares were its latest path before (97 ps short, then 16 ps at high effort): the negated thresholds now come from registers and the square of the child error is split, so the search no longer holds the latest path of any full build but the hard-output one (2 ps to spare, in a survivor sorter). Forming the two-operand sum of the products in the product stage, so that the sum stage adds only the base, is the next step. The unit runs ``make synth TOP=anp_qr``, ``TOP=anp_chan_ingest_frame``, ``TOP=anp_chan_ingest`` and ``TOP=anp_matrix_store`` meet 2.5 ns with 13 (current RTL), 185, 373 and 489 ps to spare. ``make synth TOP=anp_rotate`` misses it by 5 ps by the layout estimate, from the input port ``store_rot_rd_entry`` at its 750 ps input delay to the first multiplier stage. That entry now comes from a register of the store, and the rotation unit's layout meets the clock with 19.1 ps to spare at WC
   * - The search lane without 256-QAM misses 2.5 ns by 137 ps when synthesized on its own
     - ``make synth TOP=anp_search_lane SYNTH_BUILD=QAM256=0`` misses the clock by 137 ps by the layout estimate, and the default lane meets it with 8 ps to spare (``make synth TOP=anp_search_lane``). The latest path is the product ``w = v0 * r`` of a level element, from ``stage_params`` to ``mul_w``, logic that is the same in both builds. It was hidden behind the square of the child error, a 23 by 23-bit product that missed by 258 ps until the element squared only the 18 error bits that can reach the PED, in three parts. Two attempts were made: the first left the output stage as the latest path (95 ps short), and the second, which merged the two clamps, moved it to the multiply stage. Two register copies of ``mul_w`` marked ``keep`` were also tried and made the multiply into the copies the latest path (109 ps short in the default lane), so they were dropped. The same logic meets the clock in the default lane and in the full no-256-QAM build (35 ps to spare, ``make synth SYNTH_BUILD=QAM256=0``), and the element laid out alone meets it with over 200 ps at WC. Two more attempts started the product at a register of its own. Copies of ``r_diag`` for the two products, marked ``keep`` so that synthesis would not merge them, left the lane 222 ps short, from the copy to ``mul_w``. Radix-4 digits of ``r_diag`` coded a stage early into a register that feeds only the two products left it 114 ps short, but the default lane then missed by 57 ps on the same product, so that change was taken out again. A product split over two stages would add a cycle to every level, which the lane's 156-cycle budget has no room for
