Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and worked concrete cases through it. A second review of the plan added
cases 14 and 15, a review of the registered input stages added cases 16 to
18, and a review of the two-beat input stages of the a-priori input build, the
one-lane queue limit and the result entries of a lane added cases 35 to 37. Each row gives the failing case, its severity, the fix now in the design,
and the test or run that covers it. A covering test named here is declared in
the test lists and runs in ``make test`` unless the known-issues list says
otherwise.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A QPSK parent with centre 1.4 enumerated on the 256-QAM grid gave 1, 3 (invalid), -1, 5 (invalid), so the block was unsorted and the rank merge selected two entries for one position. A 16-QAM centre of 3.4 never tried -1 or -3
     - high
     - Enumeration walks the layer's own constellation and continues inward at an edge. Invalid children only fill the tail. Every block is asserted sorted
     - ``search_pe_l0`` to ``search_pe_l7`` (QPSK and edge centres), block-order assertion in the element checker, ``top_mixed_modulation``
   * - 2
     - At the imaginary level of layer 2, parents with different top-layer symbols have different interference, but the parent record had no room for the cancelled imaginary observation
     - high
     - The real level's survivors carry the imaginary residual to the imaginary level
     - ``search_lane_s21``, ``search_lane_s22``, ``top_random_4layer``
   * - 3
     - The bank was freed when job N's last RE read its entry, and job N+2's descriptor then overwrote it while that RE was still in the rotation pipeline
     - high
     - The rotation unit copies the descriptor at job start and never reads the bank's copy again. READ ends when the last RE leaves the rotation unit
     - ``front_rotate_short`` (120 short jobs changing K and modulation, per RE against the model), ``top_back_to_back``
   * - 4
     - Job J+1's first beat changed the active set while J's last groups were in the QR pipeline
     - high
     - Each matrix carries its bank index and the QR unit reads only that bank's descriptor
     - ``qr_banks``, ``top_back_to_back``
   * - 5
     - A commit armed the live shadow set, so a later write reached a job unchecked. A commit in the job-start cycle had no priority. After reset a job could run on unchecked reset values
     - high
     - A checked pending set is armed at commit. A same-cycle commit counts as later. After reset ``s_chan`` waits for the first accepted commit
     - ``regs_shadow``, ``regs_commit_meet``, ``regs_enable``, ``top_frame_commit``
   * - 6
     - Count-only framing never resynchronized after one lost beat or one early ``tlast``
     - high
     - Groups and jobs realign on ``tlast``, the last-group flag and the slot number, with defined padding or dropping and a sticky framing error
     - ``front_ingest``, ``front_rotate``, ``front_rotate_stall``, every ``top_frame_*`` case
   * - 7
     - At K=32 on 2x2 16-QAM the noise-augmented metric moved decisions away from ML at any K
     - high
     - The QR unit stores beta and rho per layer. The search adds beta (S^2 - s^2) to each increment and slices with rho, so leaf PEDs are the ML metric plus a constant and stay monotone
     - ``model_independent`` (model against exhaustive ML), ``top_ml_k32`` (RTL against the model), monotone-PED assertions in the element and lane checkers
   * - 8
     - Four children per parent at the top layer lost the sent symbol whenever the top-layer noise exceeded three to four half-spacings
     - high
     - The top layer takes 8 children per parent and the others 4. The caps are parameters checked against a full K-best in the model
     - Cap check in ``model_independent``, ``make accuracy``
   * - 9
     - At 3,276 subcarriers, group sizes 1 to 3 need more than 1,024 groups
     - medium
     - Such a commit is refused, and the limit stands in the known-issues list
     - ``regs_commit``
   * - 10
     - Per-job statistics were overwritten by the next short job before software read them, and a set met its clear
     - medium
     - Statistics FIFO of 8 entries with an overflow bit. A set wins over a same-cycle clear
     - ``regs_stats``, ``regs_irq``, ``top_stats_overflow``
   * - 11
     - H = 0 with zero noise had no leading one for the exponent and a noise scale of 1/0
     - medium
     - Zero largest norm gives exponent 0. Zero noise gives the largest noise scale with a saturating LLR product
     - ``qr_corner``, ``top_zero_channel``, ``top_rank_deficient``
   * - 12
     - The element as first written took 9 stages and put the K=16 latency at exactly 200 cycles
     - medium
     - One stage compares with every grid point, so the element takes 6 cycles, or 9 at the real levels from 2 on with its three cancellation stages
     - ``search_lane_s21`` (155 cycles at K=16), ``top_throughput_paced``
   * - 13
     - With 2 layers the used layers sat at levels 4 to 7, so a 2-layer 64-QAM job's top layer got the 4-child cap
     - medium
     - The layer detected j-th always sits at levels 2j and 2j+1, and the bottom levels pass their list on
     - ``search_pe_l0`` to ``search_pe_l7`` with pass-through levels, ``top_layers``
   * - 14
     - One missing ``tlast``, a missing last-group flag or a reset in traffic paired every later slot's samples with the wrong slot's channel, with no further error
     - high
     - Both inputs carry the slot number in ``tuser``. A bank keeps its job's slot number. The rotation unit drops older samples and discards a bank whose samples never came. A slot change ends dropping and closes an open job
     - ``front_ingest``, ``front_rotate``, ``top_slot_missing_tlast``, ``top_slot_missing_last_group``, ``top_slot_reset_leftover``, ``top_frame_chan_slot_change``, ``top_frame_samp_slot_change``
   * - 15
     - At K=32 on 2x2 16-QAM, level 2 kept 32 of 64 candidates and could prune the ML path, because its imaginary error appears only at level 3
     - high
     - With 2 layers and K at least twice the top layer's points, level 2 takes only the 2 nearest children a parent, so every top-layer symbol survives with its nearest real child
     - Adversarial case in ``model_independent``, ``search_pe_l2``, ``top_ml_k32``
   * - 16
     - A two-beat job (``tlast`` at beat 1 with the last-group flag) sent behind an open job is taken whole into the ``s_chan`` stage and waits there for its bank. A JOB_INFO read after both beats were taken still names the previous job (0x00020101, where the model gives 0x00030102), and a commit made then arms the waiting job, which runs with the following job's configuration (3 layers of 64-QAM at K=16 instead of 2 layers at K=4). The job that a commit arms no longer follows from the order of events at the ports, which the model and the testbench rely on
     - medium
     - Jobs start at the port. The framing unit applies the job framing to each ``s_chan`` beat as the port accepts it and pulses the job start to the register file then, so the arm, the job id, ``CFG_TAKEN`` and JOB_INFO follow the handshake. Its decisions, the configuration and the job id wait beside the beat in the stage, and the ingest acts on them when the beat leaves it. A commit after the acceptance arms the following job
     - ``top_commit_held_job``
   * - 17
     - A repeat of the last closed slot's group while the next bank holds an earlier job that waits for its samples. The framing rules drop these beats, but the ``s_chan`` ready needs an open job or a FREE bank, so the port takes the two beats that fit in the stage and then refuses the group until the earlier job's samples have freed the bank (66 beats taken, then no transfer for 20,000 cycles). A source that finishes its channel transfer before it sends the earlier job's samples hangs. Beats dropped after beat 31 without ``tlast`` in a job's last group meet the same condition
     - low
     - The bank term was removed from the ``s_chan`` ready condition. The ingest takes and drops droppable beats from the stage at one a cycle, and the stage depth limits a new job's waiting beats to two
     - ``top_chan_old_slot_held``
   * - 18
     - With 4 layers on 8 antennas, 256-QAM and K=16, a 4-RE job is followed by a job of 8 groups whose channel is still in the QR unit, and ``s_samp`` is offered every cycle. The next job's first sample is taken in the cycle after the last RE of the 4-RE job leaves the stage, because that job was open in the cycle before, and it then waits in the stage until its bank is READY. Its output leaves 437 cycles after its sample was taken, against the 200 cycles required at K=16. The interface specification says that ``s_samp`` is held while no job is open and the next bank is not READY, and does not list this wait among those of the input stage
     - medium
     - The ``s_samp`` ready flop is loaded from the rotation unit's job state after the cycle's transfers (open job, or the READY state of the bank next after a start or skip), so it falls as the RE that ends a job by count or ``tlast`` leaves the stage. A sample that ends a job by its slot number still waits in the stage
     - ``top_latency_late_channel`` (194 cycles at K=16)

1024-QAM build
--------------

The plan for the 1024-QAM build was reviewed in the same way before it was
built. Its cases are numbered on from the table above.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 19
     - 4x8 1024-QAM with samples at -15 dBFS rms: the 16-bit noise variance (LSB 2^-20 of full scale squared) holds 2.6 at 41 dB and 1 at 45 dB, so LLR magnitudes are off by up to a factor of 2, and near 48 dB it is 0, which reads as zero noise and clips every LLR. Hard decisions, and so the BER check, do not show it
     - high
     - NOISE_EXP in CFG3 moves the LSB of the noise variance per job, which keeps better than 1% resolution from 20 to 50 dB at -15 dBFS rms. Its reset value 0 keeps the released behaviour
     - ``model_llr_1024`` (LLR magnitudes against floating-point max-log on the same final list at 45 dB, known failing, see ``doc/known_issues.rst``), ``top_q1024_snr45``
   * - 20
     - Noise-free channel with correlation 0.8, first detected column 0.449 e1, the others 0.399 e^(-i pi/4) e1 + 0.299 e(j+1), x0 = 31, x1 to x3 = 31+31i: Re z0 = 66.4 saturates at 64 with 22-bit z, the centre at levels 6 and 7 moves to 25.6 and the sent 31 is never enumerated, so a confidently wrong bit leaves at infinite SNR
     - high
     - z and u take 23 bits in the 1024-QAM build (rotation output, context, cancellation, v0 and w)
     - ``top_q1024_correlated`` against the model, ``model_correlated_1024`` against a floating-point detector
   * - 21
     - The select stage already held the lane's latest path. 1024-QAM widens its picks from 16 to 32 candidates and the grid decode from 15 to 31 thresholds. A stage added at every level would put the eight levels at 163 cycles (budget 156) and the worst latency at 202 (target 200)
     - medium
     - The element keeps its stages in the 1024-QAM build, with the wider grid decode and picks inside the existing grid and select stages, and the eight levels stay at 155 cycles at K=16. The slicing of the imaginary axis at its real level was kept in reserve and not needed
     - ``make synth SYNTH_BUILD=QAM1024=1`` and ``make synth TOP=anp_search_lane SYNTH_BUILD=QAM1024=1``, ``search_lane_q1024``, ``top_q1024_throughput``, ``top_q1024_throughput_paced``, ``top_q1024_latency_late_channel`` against 200 cycles
   * - 22
     - BUILD has no free bit and the MODn codes 0 to 3 are all used. A 1024-QAM request written as MOD=3 plus a new bit that a default-build part does not store would commit and run as 256-QAM, with 8 label bits where software expects 10
     - medium
     - The 1024-QAM selection and the noise exponent sit in CFG3 and the build flag in BUILD1, new registers decoded in every build. A 1024-QAM request or a noise exponent in a build without 1024-QAM is refused with COMMIT_ERR bit 8 or 9
     - ``regs_q1024``, ``regs_release``, ``top_cfg3`` and ``top_release_regs`` (default build), ``top_q1024_cfg3``
   * - 23
     - Mixed 1024-QAM and QPSK job with equal channel gains: the QPSK column is 18.5 times the 1024-QAM column, which then has r_kk^2 of 1.5 to 6 PED LSB at the fixed PED_SHIFT and noise of 0.2 to 0.8 LSB at its operating point, so its LLRs come in coarse steps and the PED floor reorders paths
     - medium
     - In the 1024-QAM build the QR unit chooses a PED unit per group from the noise and the exponent g, stores it with the group entry, and the element shifts the increment by it. The noise scale's exponent takes it out again. The default build keeps its fixed PED_SHIFT
     - ``make accuracy-1024`` (1024-QAM layers of a 4x4 job with two 1024-QAM and two QPSK layers at K=16 within 0.3 dB of a floating-point K-best), ``qr_q1024_noise``, ``top_q1024_mixed``

8-layer build
-------------

The plan for the 8-layer build was reviewed in the same way before it was
built, with the findings below.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 24
     - 8-layer build, K=4, group size 12: lane 0 takes a vector every 2 cycles, and a level of layers 4 to 7 with the extra cancellation stage takes 10 + 2 + 4 = 16 cycles, so its context FIFO of 8 entries is full at t=16 when the ninth record is pushed. The push is refused, every later vector of that lane takes its predecessor's record, and tlast lands on the wrong RE
     - high
     - Each level boundary's context FIFO is sized from that level's own latency at one vector every 2 cycles (9 entries after levels 8, 10, 12 and 14)
     - ``top_l8_full_rate_k3``, ``top_l8_full_rate_k4``, ``search_lane_l8_k3``, ``search_lane_l8_k4``, with the lane's assertion ``a_context_room``
   * - 25
     - 8x8 256-QAM noise-free channel, column norms 0.49, columns 1 to 7 rotated by -45 degrees against column 0, every symbol 15+15i: Re z0 = 80.1 saturates at 64 with a 22-bit z, the true vector's PED saturates and the decisions are another vector's
     - high
     - z, the residual, ``v0`` and ``u_im`` take 23 bits in the 8-layer build and 24 with 1024-QAM
     - ``top_l8_correlated``, ``top_l8_q1024_correlated``, ``search_lane_l8_correlated``, ``model_correlated_8layer`` against a floating-point detector, ``make synth-stitched`` of the 8-layer lane
   * - 26
     - A build-wide coarser PED scale in the 8-layer build gives a 4-layer job PED differences of 1 LSB where the default build gives 3, so LLRs and STAT_SAT differ between builds for the same job
     - high
     - The PED unit is chosen per job from the layer count: the released rule for 1 to 4 layers and one bit coarser (c = 1) for 5 to 8, taken out again in the noise scale's exponent
     - ``top_l8_same_jobs`` and ``top_l8_q1024_same_jobs`` (the same jobs and expected outputs as the default and 1024-QAM builds), ``make accuracy-8layer``
   * - 27
     - K=1, 8 layers of 256-QAM: all 64 LLRs are clipped, the 6-bit per-RE clip count wraps to 0, the clipped flag reads 0 and STAT_CLIP gains nothing
     - medium
     - The per-RE clip count takes 7 bits and STAT_CLIP 27 bits in the 8-layer build
     - ``top_l8_k1_clip``, ``top_l8_q1024_k1_clip``
   * - 28
     - QR column step with 16 real multipliers: an 8-layer pass takes 64 cycles and two passes with their gap 68, past the 64-cycle interval, so ``s_chan`` stalls
     - medium
     - 32 real multipliers a step, one row a cycle, so both passes and the gap fit in 64 cycles
     - ``top_l8_throughput_two_jobs`` (QR interval 64.00, no refused ``s_chan`` cycle), ``qr_l8_random``
   * - 29
     - A 4-layer job in the 8-layer build passes through levels 8 to 15 and takes about 347 cycles at K=16, which neither the same-outputs promise nor the latency target stated
     - low
     - The 8-layer build's 380-cycle target applies to every job in it, and the specification states the longer latency of a job of up to 4 layers
     - ``top_l8_latency_4layer``, ``top_l8_throughput_paced`` against 380 cycles

A-priori input build
--------------------

The plan for the a-priori input build was reviewed in the same way before it
was built, with the findings below.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 30
     - 4x4 16-QAM at about 10 dB, LLR_SCALE 16, priors equal to the sent bits at 127 (a converged decoder). With the fixed PED unit one natural unit is about 1,024 PED LSB, so each disagreeing bit's penalty saturates the PED. The final list is the sent vector followed by entries at 0xFFFF, and the extrinsic LLR comes out near 60 - 127 = -67, against both channel and prior
     - high
     - In a prior job the QR unit chooses each group's PED unit from the prior weight, so that one code is 4 to 8 PED LSB, and a counter-hypothesis at the saturated PED counts as missing (LLR_CLIP with the first entry's sign)
     - ``top_prior_converged_4x4`` (the case itself) and ``top_prior_converged`` (4x8), every extrinsic sign and value against the model, ``model_prior`` (the same point without a saturated PED, and extrinsic LLRs against floating-point max-log over the same final list)
   * - 31
     - Reset in traffic after 100 of 336 prior beats of a job: the prior source sends the rest, the first job after reset takes them, and every later job of equal length is detected with its predecessor's priors, with no error. A slot change or a skipped job gives the same skew
     - high
     - ``s_prior`` carries the slot number in ``tuser[7:0]`` and the slot rules apply: an older slot's beats are dropped with PRIOR_FRAME, and a newer slot's beat cuts the open job's priors and waits for its own job
     - ``top_prior_reset``, ``top_prior_frame_samp`` (slot change), ``top_prior_frame_skip``, each followed by jobs checked bit for bit; ``front_rotate_prior`` and ``front_rotate_prior_short`` for every row of the prior framing table
   * - 32
     - LLR_SCALE 0 passed commit, so 16/LLR_SCALE divides by zero, and with a serial divider at commit a job whose first ``s_chan`` beat comes in the cycle after the commit takes the old quotient
     - medium
     - 16/LLR_SCALE comes from a constant table in the commit cycle and travels with the pending set, and PRIOR_EN with LLR_SCALE 0 is refused with COMMIT_ERR bit 10
     - ``regs_commit_prior``, ``regs_prior_prior`` (the table for every LLR_SCALE and a job that starts in the cycle after its commit), ``top_prior_commit_scale``, ``top_prior_commit``, ``top_prior_refused`` (default build)
   * - 33
     - 2x2 16-QAM at K=32 sets the narrow flag, so level 2 keeps its 2 nearest children. Centre at -0.8 with r^2 = sigma^2 and priors of 10 natural units on both bits of that axis give totals 10.04, 23.24, 4.84 and 24.44 for -1, +1, -3, +3, so the MAP point -3 is third and never enumerated
     - medium
     - With the narrow flag a prior job's level 2 enumerates the 4 nearest children, and the element keeps the 2 first in key order with their penalties
     - ``model_prior`` (exhaustive max-log MAP at K=32 on 2x2 QPSK and 16-QAM with priors, and that case), ``top_prior_narrow``, ``search_pe_l2_prior``, ``search_lane_prior_narrow``
   * - 34
     - Zero channel and zero noise with priors: the prior weight from the noise is 0, so the priors never enter the metric, every PED is 0 and the extrinsic LLR is -L_A (a prior of +100 comes back as -100, where 0 is right)
     - medium
     - The prior weight is normalized by the PED unit and the noise floor of 1 sets the unit of a group with zero noise, so every nonzero prior enters the metric. A zero channel gives extrinsic LLRs within one code of 0 and a noise-free channel gives the clip
     - ``top_prior_zero_channel``, ``top_prior_noise_free``, ``model_prior``
   * - 35
     - A-priori input build: a 4-RE prior job, a 1-RE job with its bank READY, then a 96-RE job whose channel is still in the QR unit, ``s_samp`` offered every cycle and priors one every 8 cycles after 60. The 1-RE job's sample waits at the stage output before its job starts, so the closing rule of the open job does not see it, and the next job's first sample is taken into the stage, where it waits for its channel: 616 cycles from that sample to its output beat
     - medium
     - The stage's rule looks only at the beat the rotation unit sees: no beat is taken in a cycle in which one leaves with a second behind it, a waiting beat admits one behind it only when its job is open or starting and its slot number matches, and the only RE of a starting job closes it (Interface specification, Input stages)
     - ``top_review_prior_one_re_job``
   * - 36
     - One-lane build: a K=12 job of 240 REs, then a K=16 job of 4x8 64-QAM with its bank READY, samples every cycle. The queue limit follows the job that the rotation unit last started, so the first K=16 samples are admitted under the K=12 limit behind a fuller queue: 204 cycles on the first K=16 vector
     - medium
     - The limit follows the job of the next beat taken, the open job after the cycle or else the job of the next bank, so the first K=16 samples wait at the source until at most one vector is queued
     - ``top_review_one_lane_k12_to_k16``
   * - 37
     - Default build: a K=32 job followed by a K=16 job of the same shape. A vector whose K is below the previous vector's waits until its lane is empty (Arnprior-MIMO microarchitecture, Dispatch), which the interface specification does not state: 420 to 436 cycles on the first six K=16 vectors. The rule predates this review
     - medium
     - None in this release. Listed in the known issues
     - ``top_review_k32_to_k16`` (fails, listed in ``dv/known_failing.txt``)
