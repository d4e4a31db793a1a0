Verification
============

The block has one transaction-level reference model, ``dv/model/anp_model.py``,
written from the interface specification. It is bit-exact and gives the
expected values of every unit test that checks arithmetic and of every
top-level test. Where the model and the RTL disagree, the specification
decides which one is fixed.

Checks in the per-landing run
-----------------------------

``.ci/run`` runs ``make lint elab formal coverage mutants test`` in that
order and ends with the test count. Lint and elaboration run one make target
per build, and the coverage and mutant runs size their worker pools by the
cores the run may use. What these targets do for the 1024-QAM build is set
out under 1024-QAM build.

The per-landing run aims at about 30 minutes on 8 cores and must finish in
under 100 minutes on two, which leaves it about 190 CPU minutes. Coverage
takes most of it in its Verilator builds, one for each testbench and parameter
set, so the coverage step of the per-landing run counts the default build
only. ``make test`` runs every declared test but those declared with ``.ci :=
no``. Seven top-level tests of the a-priori input build carry that mark
(A-priori input build, Tests outside the per-landing run). Before that build
no test carried it, because the simulator runs of every test took about 21
CPU minutes. The CPU time of each step, user and
system time of its make target on the shared build machine, was:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Make target
     - CPU minutes
     - Run
   * - ``lint``
     - 6.0
     - commit a607095
   * - ``elab``
     - 0.6
     - commit a607095
   * - ``formal``
     - 9.8
     - commit a607095
   * - ``coverage``
     - 52.9
     - commit bb32f65, 58 builds, 161 tests
   * - ``mutants``
     - 12.9
     - commit a607095, 41 rows (49 since m57 to m70)
   * - ``test``
     - 20.9
     - commit a607095, 386 tests

Two targets outside the per-landing run check the rest. Both must pass before
every landing that changes the RTL.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - What it runs
   * - ``make test-full``
     - Every declared test in the simulator
   * - ``make coverage-full``
     - Every declared test in Verilator but the six listed under ``coverage`` below, with the counts of every build merged, in ``build/coverage_full``

The timed runs of ``.ci/run`` on a clean clone with an empty ``HOME``, on
commit 0877602. Both passed (536 tests passed, 2 known failing, 55 mutants
killed). The 8-core run had the machine to itself. During the two-core run
(``taskset -c 0,1``) equivalence proofs and coverage runs held other cores.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Cores
     - Minutes
     - Commit
   * - 8
     - 19
     - 0877602
   * - 2 (``taskset -c 0,1``)
     - 66
     - 0877602

An earlier 8-core run on commit 79efcc2 took 32 minutes with the machine
loaded by layouts, syntheses and proofs (one-minute load up to 65), and
stopped at its coverage step on a testbench reader that Verilator took
otherwise than the simulator, mended since.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - What it checks
   * - ``lint``
     - Verilator ``-Wall`` and slang on the default build and the builds with one lane, hard output only, no 256-QAM, 4-bit LLRs, 65,536 groups a bank and 1024-QAM (``QAM1024=1``), the three 8-layer builds (``LAYERS_MAX=8``, with ``QAM1024=1``, and with one lane, hard output, no 256-QAM and ``KMAX=8``), and the three a-priori input builds (``PRIOR_INPUT=1``, with ``QAM1024=1`` and with ``LAYERS_MAX=8``). The waivers and their reasons are in ``lint/verilator.vlt``
   * - ``lint-unread``
     - Part of ``lint``. In the default build, the 1024-QAM build (``QAM1024=1``), the a-priori input build (``PRIOR_INPUT=1``), ``top_small`` and ``top_small_prior``, every input bit of a unit kept by the layout that no logic of the unit reads has a row with its reason in ``lint/unread_inputs.txt``, and every row still matches such a bit. ``make lint-unread-full`` also runs the optimizer, in about 20 minutes. ``make lint-unread-l8`` runs the same check on the 8-layer build and the 8-layer 1024-QAM build outside the per-landing run (8-layer build, Unread inputs)
   * - ``elab``
     - The synthesis front end reads each of the thirteen builds of ``lint`` and refuses latches, combinational loops, undriven and multiply driven nets. ``elab-refuse`` requires Verilator to stop on ``QAM1024=1 QAM256=0`` with the message ``QAM1024 needs QAM256``, on ``LAYERS_MAX=6`` with ``LAYERS_MAX must be 4 or 8`` and on ``PRIOR_INPUT=1 SOFT_OUTPUT=0`` with ``PRIOR_INPUT needs SOFT_OUTPUT``
   * - ``formal``
     - The prove and bounded tasks of the proofs below, in parallel. ``make formal-cover`` runs their reachability covers, which are not part of the per-landing run
   * - ``coverage``
     - The tests of the default build run in Verilator with line, branch and cover-point counting, and the counts of the runs that pass are merged. These are the top-level tests without parameters (``dv/top/tb_top.f`` and ``dv/top/tb_top_macros.f``) and the unit tests that set no build option away from its default (``BUILD_DEFAULTS`` in ``dv/coverage/coverage.mk``). The tests of the 1024-QAM, 8-layer and other builds are not counted, and so the lines and branches that only those builds elaborate, among them the 8-layer arms, are not in the figure. ``make coverage-full`` counts every build, and its figure stands beside this one in ``README.rst``. A unit test that does not build or pass in Verilator is listed in the report and left out of the merge; unless it is one of the three simulation forms of the proofs, whose checkers Verilator refuses, or a test of ``dv/known_failing.txt``, it fails the target, so that a build lost to the machine's memory does not lower the figure unseen. A failing top-level test fails the target. ``top_stat_clip_saturation`` runs only in the simulator, because its 1.09 million cycles ran past the 15-minute run limit in the unoptimized coverage build of the top. The report lists it with that reason, and the counter saturation it reaches is counted by ``back_out_pack_saturate``. The five top-level tests of the 8-layer build with one other option (``top_l8_basic_one_lane``, ``_hard``, ``_no_qam256``, ``_llr_w4`` and ``_kmax4``) run only in the simulator in ``make coverage-full`` too, because each would need a coverage build of the 8-layer top of its own, about 5 CPU minutes of compiling, for lines that other builds count. Their 8-layer lines are counted by the ``LAYERS_MAX=8`` and 1024-QAM 8-layer builds, and the lines of their option by the 4-layer build of that option. ``top_prior_zero_equal`` runs only in the simulator too, because it is listed in ``dv/known_failing.txt`` and a failing top-level test fails the target, and so does ``top_review_prior_one_re_k32_to_k16`` for the same reason. ``top_l8_full_rate_k4_one_lane`` and ``top_l8_rate_k2_one_lane`` run only in the simulator as well, for the reason of the five 8-layer tests above. ``top_prior_zero`` counts the same kind of jobs. ``back_out_pack_saturate`` and ``back_out_pack_l8_saturate`` are built with C++ optimization because of their length. Each coverage run is limited to 15 minutes of its own processor time, so that the load of the machine does not decide a verdict, and to an hour of wall-clock time. Lines and branches of the synthesizable RTL must reach 90% in both targets, with the exclusions and their reasons in ``dv/coverage/exclusions.txt``
   * - ``mutants``
     - Every row of ``dv/mutants/mutants.tsv`` with status ``ci`` is applied to a copy of the tree and run against its tests. A mutant counts as killed only when a test fails in simulation. A build error or a wall-clock time-out is not a kill. Rows marked equivalent are proved by ``make mutants-equiv``, which is not part of the per-landing run. Its rows were last proved in separate runs of ``python3 dv/mutants/mutants.py equiv`` on the loaded build machine, each row within two hours (Mutants below). ``python3 dv/mutants/mutants.py equiv ID`` proves one row
   * - ``test``
     - Every declared test but those declared with ``.ci := no``, which ``make test-full`` runs. Unit tests of each area, the model's independent checks (``model_independent``, and ``model_correlated_1024`` and ``model_llr_1024`` of the 1024-QAM build), the simulation forms of the proofs (``formal_sim_*``) and the top-level cases (``top_*``)

Unit tests
----------

Each unit has directed and random tests on fixed seeds, with backpressure and
reset in mid-traffic where the unit has a handshake. The QR unit and the
survivor sorter, the hardest units, have their own testbenches. The QR test
checks 548 groups bit for bit against the model and measures the initiation
interval. The sorter test runs every K from 1 to KMAX against an independent
sort in the testbench, with ties at the saturated PED and invalid entries.
Three level element tests, a search lane test and a sorter test also run on
the build without 256-QAM, with used layers drawn from the modulations that
build accepts.

Weak matrices, whose used components of A24 all lie in 0 to 255 and which
take exponent 13, have tests of their own in each build. Because A24 is
``rnd(H * c_l, 8)``, the smallest nonzero component the ports can give is 20
(256-QAM, H = 1) in the default build. A component of 1 cannot be driven, and
noise rows below 256 need NOISE_EXP, so the default-build set has noise 0.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and check
   * - ``qr_weak``
     - 104 groups: two weak matrices for every layer count from 1 to 4 and
       antenna count from 1 to 8, one with full-scale values on the unused
       rows and columns. A sparse weak matrix of each modulation on each
       layer count, and a ramp per modulation, so that every A24 value the
       ports can give from 1 to 255 is driven. A single component of 20 (I or
       Q, at either corner) and of 181 (QPSK), every component 255, one weak
       column beside zero columns, and a zero matrix in use with full-scale
       values outside it (g = 0). Two neighbours one step past weak, 275 or
       -20 in one component, which give P = 1 and also g = 13. Bit for bit
       against the model, and every group within the accuracy bound, which
       the generator requires of every group and which the release rule
       (g = 0) misses on 101 of them
   * - ``qr_weak_gaps_reset``
     - 60 groups drawn as weak, zero in use or ordinary, so that every ordered
       pair of the three kinds occurs, about half of the weak and zero groups
       with full-scale values outside the used rows and columns. Input gaps
       in 30% of cycles, both bank descriptors changing after beat 0, and a
       reset at group 17

The edge case of the rotation tests (``front_rotate_edge``) rotates samples
at exponent 13 to values at and beyond the 22-bit limit of z. The unit tests
of the 1024-QAM build are listed under 1024-QAM build, and those of the
a-priori input build under A-priori input build.

The store and rotation tests also run in the 8-layer build, alone and with
1024-QAM (names ending in ``_l8`` and ``_l8_q1024``). The store tests check
that the RAM word is 1,555 bits in the default build, 3,603 in the 8-layer
build and 4 more with 1024-QAM, and that every field beyond the build reads
as zero. The 8-layer rotation generator draws 1 to 8 layers and entries with
eight steps and 28 off-diagonals, and its edge job adds values at the 23- and
24-bit limits of z. The rate tests (``front_rotate_rate`` and its 8-layer
forms) run long clean jobs with samples offered in every cycle and the output
always ready. They fail if more gaps of over 2 cycles between accepted
samples occur than there are jobs, so one RE is taken every 2 cycles except
where a job starts.

The RAM wrapper tests with ``ANP_SYNTH_MACROS`` run on the macro models, at
shapes that make the wrappers pick every macro of their tables except
``fakeram7_64x256``, which never gives the least area. Each test checks every
read against a plain array in the testbench and the picked macro shape against
the one that a separate calculation of the tiling areas gives
(``MACRO_DEPTH``, ``MACRO_WIDTH``). The shapes include those of the matrix
store at 1,024, 256 and 64 groups a bank and of the dispatcher's result
buffer. The top-level cases ``top_random_4layer_macros`` and
``top_back_to_back_macros`` run the default build on the macro models.

Every other reset in the input stage tests falls and rises between two rising
edges, and ``in_ready`` must then be low at the next edge.

Bound checkers
--------------

Most units have a checker module (``anp_UNIT_chk.sv``) beside them, bound
into every instance by the bind file of the area. The checkers and the bind files are named only in the checker lists
(``rtl/AREA/AREA_chk.f``), so synthesis never reads them. They run in every
simulator test and in the Verilator coverage builds, whose report lists their
cover points.

Reset handling
~~~~~~~~~~~~~~

Every checker that has a reset takes it from its own instance of
``anp_chk_reset`` (``rtl/common/anp_chk_reset.sv``, in the common checker
list). Its output ``chk_rst_n`` falls with ``rst_n``, is still low at the
first rising edge after ``rst_n`` is high again and rises at the falling edge
after that one. A pulse of ``rst_n`` that falls and rises between two rising
edges therefore gives one rising edge with ``chk_rst_n`` low.

Properties are disabled with ``disable iff (!chk_rst_n)``, and the checks of
reset values are written as ``!chk_rst_n |-> ...``, so they also hold at the
first edge after a reset and catch a register that misses a short pulse.
``rst_n`` itself is read only by the checkers' own registers.

The release is placed on the falling edge because the two simulators read
``disable iff`` at different times. Verilator reads it only at the clock edge,
so ``disable iff (!rst_n)`` misses a pulse between two edges and an attempt
that spans the pulse fails on the reset values. The simulator reads it after
the updates of the edge, so a register that rises at the first edge would not
disable the attempts that start at that edge, among them those that compare
with a ``$past`` value from before the reset. Both simulators see a signal
that changes at the falling edge alike.

Input stage and queue
~~~~~~~~~~~~~~~~~~~~~

The input stage checker counts the beats held from the accepted and the
handed-over beats at the ports, and states the ready rule of the Input stages
section of the interface specification with that count. It reads the stage's
own count only to compare it with its own. The queue checker counts its
entries from the push and pop handshakes in the same way.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - ``a_ready_rule``
     - ``in_ready`` in cycle t+1 equals ``enable`` in cycle t and fewer than
       DEPTH beats held after the transfers of cycle t
   * - ``a_ready_in_reset``
     - ``in_ready`` is low while ``chk_rst_n`` is low
   * - ``a_no_overflow``
     - A beat is accepted only while fewer than DEPTH beats are held
   * - ``a_count_matches``
     - The stage's count equals the beats held. In the queue checker, the
       queue's count equals its entries
   * - ``a_no_push_full``, ``a_no_pop_empty``
     - The queue takes a push only while it holds fewer than DEPTH entries and
       gives a pop only while it holds one
   * - ``a_push_held``
     - A push that the queue refuses is offered again in the next cycle with
       the same data
   * - ``c_take_after_full``
     - Cover: a beat is accepted in the cycle after a full stage handed one
       over, which the ready rule allows only through the room left after the
       hand-over

The earlier ready rule compared ``in_ready`` with the stage's own next count,
so it repeated the design and passed with a count that ignored hand-overs.
``a_no_push_full`` and ``a_no_pop_empty`` compared the handshakes with the
full and empty flags that the queue derives from the same count, which
``a_ready_full`` and ``a_valid_empty`` already tie to it, so they could not
fail. Every user of the queue in the block (the input stage, the context queue
of the search lane, the order and output queues of the dispatcher, and the
context and result queues of the rotation unit) pushes without reading
``push_ready``, so a refused push there is a lost entry, which
``a_push_held`` reports. The queue's own testbench holds every refused offer.

The cover point ``c_take_while_full`` was removed. It counted a take and a
hand-over in the same cycle, which the one-entry stage never shows because it
takes a beat only when it is empty, while a take into a full stage, which its
name describes, is what ``a_no_overflow`` forbids.

Each of these checks was seen to fail on a deliberate bug in a copy of the
tree, in the unit test named. Where the bug needs a reset pulse between two
edges and the testbench has none, the copy's testbench adds five such pulses
while a beat is held, and the same testbench on the correct RTL fails no
checker. The last column names the checker's first failures in the simulator
and, where it was run, in Verilator:

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Bug
     - Test
     - First failing check
   * - The stage's next count ignores a hand-over, so ``in_ready`` rises one
       cycle late after a full stage hands a beat over
     - ``common_input_stage``
     - ``a_ready_rule``. The earlier checker reported nothing
   * - ``in_ready`` from the count before the transfers of the cycle
     - ``common_input_stage``
     - ``a_ready_rule``, ``a_no_overflow``, then ``a_push_held`` of the queue
   * - ``push_ready`` high when the queue is full
     - ``common_fifo_depth5``
     - ``a_no_push_full`` and ``a_ready_full``
   * - The ready register of the stage reset only at a clock edge, so a pulse
       between two edges leaves ``in_ready`` high
     - ``common_input_stage``
     - ``a_ready_in_reset`` at the first edge after a pulse, in both
       simulators
   * - The output valid register of the skid buffer reset only at a clock
       edge
     - ``common_skid``, ``back_out_pack``
     - ``a_reset_idle`` of the skid checker and of the output packer checker
       at the first edge after each pulse. The earlier checkers, which read
       ``!rst_n`` at the edge, reported none of the pulses
   * - None in the RTL. ``a_out_stable`` of the input stage disabled by
       ``!rst_n`` instead of ``!chk_rst_n``
     - ``common_input_stage`` in Verilator
     - ``a_out_stable`` at the first short pulse, an attempt that spans it.
       With ``chk_rst_n`` the test passes

Top-level tests
---------------

``dv/top/tb_top.sv`` reads the stimulus and expected files that
``dv/model/gen_top.py`` writes for one named case. It drives APB, ``s_chan``
and ``s_samp`` with random gaps, applies random ``m_out`` backpressure, and
checks every output beat, register read and statistics entry in order. The
DUT starts from a random state, and a cycle watchdog fails a hung test. The
cases cover the corner cases of the requirements and every framing row of the
interface specification, and they run on the default build, on one lane, on
the hard-output build, with 4-bit LLRs and without 256-QAM. The cases of the
1024-QAM build are listed under 1024-QAM build, those of the 8-layer build
under 8-layer build, and those of the a-priori input build under A-priori
input build.

``top_weak_channel`` runs five jobs on weak channels with noise 0 (every
used port value of the channel from 1 to the largest that keeps A24 at 255
or below, and from 0 in one job), with 1 to 4 layers, every modulation, K
from 4 to 32, both bit orders, and samples 60 times the channel's scale in
the last job. ``m_out`` is ready in 40% of cycles. The case writer stops
unless every group is a weak matrix with g = 13 in the model. Because the
noise is 0, the LLRs clip wherever the two PEDs differ, and the LLRs, hard
bits and statistics are checked against the model.

The cases of the build without 256-QAM mix QPSK, 16-QAM and 64-QAM across the
layers of one vector at K=32 and at K=1, with 1 to 4 layers, 256-QAM on unused
layers and jobs that overlap. The expected LLR slots and hard bits 8l+6 and
8l+7 of every layer l are zero in that build. One case commits 256-QAM on a used layer and checks that
the commit is refused with COMMIT_ERR bit 3 and that the following jobs run
with the configuration committed before it. The 4-bit LLR case also checks
that an LLR_CLIP above 7 is refused, and the hard-output cases check that the
clipped flag and STAT_CLIP stay zero and that LLR_CLIP is not checked.

The ``top_q1024_*`` cases run the 1024-QAM build. Where a case exists for a
property of its stimulus, the case writer measures that property on the model
and stops with an error when it is not met:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Property asserted by the case writer
   * - ``top_q1024_k_large``
     - Every RE has fewer valid candidates than K after level 0, and at least
       16 REs (the job with a QPSK layer detected first) after levels 0 to 2
   * - ``top_q1024_saturated_ped``
     - Every final list holds two or more valid entries at PED 0xFFFF, and in
       at least half of the REs the ML entry ties there with an entry whose
       bits differ
   * - ``top_q1024_zero_channel``
     - Every column step of every group is null
   * - ``top_q1024_weak_channel``
     - Every group is a weak matrix with g = 13
   * - ``top_q1024_rank_deficient``
     - Every group has at least one null column step and one that is not
   * - ``top_q1024_correlated``
     - Re z of step 0 lies beyond the 22-bit range, and the model's ML
       candidate and a floating-point zero-forcing detector on the port values
       both give the sent symbols of the four directed vectors, while the same
       search with 22-bit z and u misses them

``top_q1024_job_change`` runs with ``+change_min=8``. The testbench then
counts the vectors taken on ``s_samp`` and not yet out on ``m_out`` when the
first sample of each new job is taken, and fails unless every job change
meets at least 8 of them with ``m_out`` held at least once before they have
all left. ``top_q1024_random_cfg`` draws eight overlapped jobs with 1 to 4
layers, any modulation beside 1024-QAM, K from 1 to 32, noise exponents, bit
orders, LLR scales from 1 to 3 and clips from 64 to 127.
``top_release_regs`` runs in the default build and accesses only the
registers of release 1.0. It reads every register at reset, writes the
read-only registers, the shadow set with partial strobes and unmapped
addresses, makes commits refused for each release 1.0 reason and a
combination of them, and runs four jobs. The case writer checks the model's
ID, BUILD and COMMIT_ERR values against the release 1.0 values written out in
the case, and stops if the case touches CFG3, BUILD1 or CFG4.

The stream drivers and ``m_out_tready`` change one time unit after the rising
edge, and the APB signals at the falling edge. A stream with ``tvalid`` low
carries random ``tdata``, ``tuser`` and ``tlast``. Every case fails when
``s_chan_tready`` or ``s_samp_tready`` changes while ``rst_n`` is high at a
time other than that of a rising edge, which can only come from a
combinational path from an input port. ``+ready_check=0`` turns this check off.

With ``+measure`` the testbench prints the issue interval, the ``s_samp``
stall cycles and the latency from each sample's handshake to its output beat.
``+latency_limit=N`` also fails the test when a latency exceeds N cycles,
``+interval_limit=N`` when the mean issue interval after the first eighth of
the vectors exceeds N cycles by more than the window's resolution (the
largest gap over the number of gaps measured, printed as
``issue_interval_resolution_cycles``), and ``+stall_free`` when ``s_samp`` is refused
after the first eighth of its beats. A case with a limit fails when it has too
few vectors to be measured. The testbench also prints the vector with the
largest latency, with the cycles in which it was taken and offered on
``m_out``, the largest latency of each job and, where a limit is exceeded, the
number of vectors above it. The limit holds for every vector of the case, so
the jobs at K=12 and K=32 ahead of a K=16 job in the review cases are held to
it too.

With ``+samp_after_chan`` the testbench fails when ``s_samp`` takes a sample
of a job before the third cycle after the one in which ``s_chan`` took the
last beat of the job's channel. The job's bank turns READY only when the QR
unit has written its last group, which the ingest takes from the ``s_chan``
stage in the cycle after that beat was taken at the earliest. READY shows from
the cycle after the write, and ``s_samp_tready`` follows it one cycle late
(interface specification, Input stages). Jobs are told apart by their slot
numbers, so the check is set only in cases whose channels are framed without
error and whose jobs each have a slot number of their own. For each
job the testbench prints the cycles in which its first and last ``s_chan``
beats and its first sample were taken.

The tests below check the issue interval against max(2, ceil(K/2)/NUM_LANES)
and the latency at K=16 against 200 cycles, and the prior jobs against one RE
every 2 cycles. Unless a row says otherwise, ``s_samp`` is offered in every
cycle. In each, ``m_out`` is always ready and every beat is checked against
the model. The one-lane rows at K=10, 12 and 14 give the interval its limits of 5,
6 and 7 cycles on either side of the queue limit at K above 12.

.. list-table::
   :header-rows: 1
   :widths: 36 18 46

   * - Test
     - Build
     - Stimulus and limits
   * - ``top_rate_k2``
     - default
     - One 2x4 16-QAM job of 240 REs in groups of 12 at K=2, its channel written first, ``+interval_limit=2``
   * - ``top_rate_k4``
     - default
     - The same job at K=4, ``+interval_limit=2``
   * - ``top_rate_k6``
     - default
     - The same job at K=6, ``+interval_limit=2``
   * - ``top_rate_k8``
     - default
     - The same job at K=8, ``+interval_limit=2``
   * - ``top_rate_k1_one_lane``
     - one lane
     - The same job at K=1, ``+interval_limit=2``
   * - ``top_rate_k2_one_lane``
     - one lane
     - The same job at K=2, ``+interval_limit=2``
   * - ``top_rate_k4_one_lane``
     - one lane
     - The same job at K=4, ``+interval_limit=2``
   * - ``top_rate_k6_one_lane``
     - one lane
     - The same job at K=6, ``+interval_limit=3``
   * - ``top_rate_k8_one_lane``
     - one lane
     - The same job at K=8, ``+interval_limit=4``
   * - ``top_rate_k10_one_lane``
     - one lane
     - The same job at K=10, ``+interval_limit=5``
   * - ``top_rate_k12_one_lane``
     - one lane
     - The same job at K=12, ``+interval_limit=6``
   * - ``top_rate_k14_one_lane``
     - one lane
     - The same job at K=14, ``+interval_limit=7``
   * - ``top_rate_k2_prior_input``, ``top_rate_k8_prior_input``
     - a-priori input
     - The same job at K=2 and K=8, ``+interval_limit=2``
   * - ``top_rate_k2_one_lane_prior_input``, ``top_rate_k4_one_lane_prior_input``
     - a-priori input, one lane
     - The same job at K=2 and K=4, ``+interval_limit=2``
   * - ``top_rate_k2_l8_q1024_prior_input``
     - a-priori input, 8 layers, 1024-QAM
     - The same job at K=2, ``+interval_limit=2``
   * - ``top_rate_prior_k2``
     - a-priori input
     - The same job at K=2 with Gaussian priors (I_A 0.9) and LLR_SCALE 16,
       its bank READY before the first sample, ``s_prior`` also offered in
       every cycle, ``+interval_limit=2``
   * - ``top_rate_prior_k2_even``, ``_behind1``, ``_behind2``, ``_ahead1``
     - a-priori input
     - The prior job with both streams on a schedule of one beat every 2
       cycles, the first priors offered in the cycle of their sample, 1 or 2
       cycles behind it or 1 cycle ahead, ``+schedule_slip +interval_limit=2
       +stall_free``
   * - ``top_rate_prior_k2_one_lane``, ``top_rate_prior_k2_even_one_lane``,
       ``_behind1_one_lane``, ``_behind2_one_lane``, ``_ahead1_one_lane``
     - a-priori input, one lane
     - The five prior tests above with ``NUM_LANES=1``
   * - ``top_latency_one_lane``
     - one lane
     - 960 REs of 4x8 64-QAM at K=16 in groups of 12, ``+latency_limit=200 +interval_limit=8``
   * - ``top_latency_late_channel_one_lane``
     - one lane
     - A 4-RE job followed by that job while its channel is still in the QR unit, with the same limits
   * - ``top_latency_one_lane_hard_no_qam256``
     - one lane, hard output, no 256-QAM
     - The case of ``top_latency_one_lane`` with the same limits
   * - ``top_review_prior_one_re_job``
     - a-priori input
     - Prior jobs of 4, 1 and 96 REs of 4x8 256-QAM at K=16, the 1-RE job's
       bank READY and the third job's channel still in the QR unit, the
       priors one every 8 cycles from a delay of 60 cycles
       (``+prior_period=8 +prior_delay=60``), ``+latency_limit=200``
   * - ``top_review_one_lane_k12_to_k16``
     - one lane
     - A 240-RE job of 4x8 64-QAM in groups of 12 at K=12 followed by the
       same job at K=16, both banks READY, ``+latency_limit=200``
   * - ``top_review_k32_to_k16``
     - default
     - The same two jobs with the first one at K=32, ``+latency_limit=200``.
       Known failing
   * - ``top_review_prior_one_re_k32_to_k16``
     - a-priori input
     - A 1-RE prior job at K=32, then a 96-RE prior job at K=16, both of
       4x8 256-QAM in groups of 12 with their banks READY, samples and
       priors offered in every cycle, ``+latency_limit=200``. Known failing
   * - ``top_review_prior_one_re_late_channel``
     - a-priori input
     - A 1-RE prior job of 4x8 256-QAM at K=16 in groups of 12 with its bank
       READY, then a 96-RE prior job of the same kind. The second job's 8
       groups are sent from the cycle in which the first job's sample is
       first offered, and from then on samples and priors are offered in
       every cycle, ``+latency_limit=200 +samp_after_chan``
   * - ``top_review_prior_one_re_late_channel_one_lane``
     - one lane, a-priori input
     - The same case with the same limits
   * - ``top_review_prior_l8_q1024_one_re_late_channel``
     - 8-layer 1024-QAM, a-priori input
     - The same case in groups of 64 beats, ``+latency_limit=380
       +samp_after_chan``
   * - ``top_review_prior_l8_q1024_one_re_random``
     - 8-layer 1024-QAM, a-priori input
     - Eight prior jobs at K=16 of 1 to 8 layers and random modulations in
       groups of 12, four of them of one RE and the others of 6 to 96 REs.
       Each job is committed once the channel ahead of it has been taken, so
       its channel enters as the job two places ahead ends and its samples
       and priors queue behind those of the job ahead, ``+latency_limit=380
       +samp_after_chan``
   * - ``top_review_one_lane_k12_to_k16_hard_no_qam256``
     - one lane, hard output, no 256-QAM
     - The case of ``top_review_one_lane_k12_to_k16`` with the same limit
   * - ``top_review_prior_one_lane_long_job``
     - one lane, a-priori input
     - One prior job of 960 REs (4x8 256-QAM, K=16, 240 subcarriers x 4
       symbols, group 12, LLR_SCALE 16) with its bank READY and Gaussian
       priors (I_A 0.9), ``+latency_limit=200 +interval_limit=8``
   * - ``top_review_prior_one_lane_long_job_without_priors``
     - one lane, a-priori input
     - The same job with PRIOR_EN = 0 and no ``s_prior`` beats, with the
       same limits
   * - ``top_review_prior_two_one_re_late_channel``
     - a-priori input
     - Two 1-RE prior jobs with their banks READY, then a 96-RE prior job, all
       of 4x8 256-QAM at K=16 in groups of 12. The third job's channel is sent
       from the cycle in which the first sample is offered and waits for the
       first job's bank, and samples and priors are offered in every cycle,
       ``+latency_limit=200 +samp_after_chan``
   * - ``top_review_prior_two_one_re_late_channel_one_lane``
     - one lane, a-priori input
     - The same case with the same limits
   * - ``top_review_prior_five_one_re_late_channel_behind1``
     - a-priori input
     - Prior jobs of 5 REs and 1 RE with their banks READY, then the 96-RE job.
       Samples and priors are on a fixed schedule of one every 4 cycles with the
       priors 1 cycle behind (``+samp_period=4 +prior_period=4 +samp_delay=0
       +prior_delay=1``), so the 1-RE job's sample waits for its prior when the
       next sample is offered, ``+latency_limit=200 +samp_after_chan``
   * - ``top_review_prior_five_one_re_late_channel_behind2``
     - a-priori input
     - The same case with the priors 2 cycles behind
   * - ``top_review_prior_five_one_re_late_channel_behind3``
     - a-priori input
     - The same case with the priors 3 cycles behind
   * - ``top_review_prior_five_one_re_late_channel_behind3_one_lane``
     - one lane, a-priori input
     - The same case with one beat every 8 cycles and the priors 3 cycles
       behind, with the same limits
   * - ``top_review_prior_one_re_late_channel_samp_every2``
     - a-priori input
     - The case of ``top_review_prior_one_re_late_channel`` with each sample
       offered 2 cycles after the one before was taken (``+samp_period=2``)
       and the priors in every cycle, with the same limits
   * - ``top_review_prior_one_re_late_channel_samp_every3``
     - a-priori input
     - The same case with ``+samp_period=3``
   * - ``top_review_prior_one_re_late_channel_samp_every3_one_lane``
     - one lane, a-priori input
     - The same case with the same limits
   * - ``top_review_prior_two_re_late_channel``
     - a-priori input
     - A 2-RE prior job with its bank READY, then the 96-RE job, so that the
       job's first RE is also its last but one, ``+latency_limit=200
       +samp_after_chan``
   * - ``top_review_prior_two_re_late_channel_one_lane``
     - one lane, a-priori input
     - The same case with the same limits
   * - ``top_review_prior_three_re_late_channel``
     - a-priori input
     - The same case with a 3-RE job ahead
   * - ``top_review_prior_three_re_late_channel_one_lane``
     - one lane, a-priori input
     - The same case with the same limits
   * - ``top_review_prior_two_three_re_late_channel``
     - a-priori input
     - Prior jobs of 2 and 3 REs ahead of the 96-RE job, with the same limits
   * - ``top_review_prior_one_re_without_priors_late_channel``
     - a-priori input
     - A 1-RE job with PRIOR_EN = 0 and no ``s_prior`` beat, then the 96-RE
       prior job, whose priors are offered from the start and wait in their
       stage, ``+samp_after_chan``. Its vectors and ``s_prior`` beats do not
       pair, so the latency is not measured
   * - ``top_review_prior_one_re_without_priors_late_channel_one_lane``
     - one lane, a-priori input
     - The same case with the same check
   * - ``top_review_prior_one_re_late_channel_without_priors``
     - a-priori input
     - A 1-RE prior job, then the 96-RE job with PRIOR_EN = 0,
       ``+samp_after_chan``, the latency not measured
   * - ``top_review_prior_late_one_re_late_channel``
     - a-priori input
     - A 5-RE prior job with its bank READY, then a 1-RE job whose channel is
       in the QR unit when the first sample is offered and the 96-RE job, whose
       channel waits for the first job's bank, ``+latency_limit=200
       +samp_after_chan``
   * - ``top_review_prior_one_re_no_tlast_late_channel``
     - a-priori input
     - The case of ``top_review_prior_one_re_late_channel`` with the 1-RE
       job's sample sent without tlast, so that it ends its job by count, and
       its ``s_prior`` beat with tlast, with the same limits
   * - ``top_review_prior_stale_sample_late_channel``
     - a-priori input
     - Prior jobs of 5 REs and 1 RE, then the 96-RE job, with the 5-RE job's
       last sample sent twice. The copy is dropped by its slot number ahead of
       the 1-RE job's sample, ``+samp_after_chan``. The dropped beat leaves the
       samples and output beats unpaired, so the latency is not measured
   * - ``top_review_prior_tlast_early_late_channel``
     - a-priori input
     - A 5-RE prior job ended after 2 REs by tlast on both streams, then the
       96-RE job, ``+latency_limit=200 +samp_after_chan``
   * - ``top_review_prior_tlast_early_one_re_late_channel``
     - a-priori input
     - The same 5-RE job ended by tlast, then a 1-RE job with its bank READY and
       the 96-RE job, ``+latency_limit=200 +samp_after_chan``
   * - ``top_review_prior_slot_change_late_channel``
     - a-priori input
     - The 5-RE job ended after 2 REs by the slot number of the 96-RE job's
       first sample, neither stream carrying tlast, only the beats checked
       against the model
   * - ``top_review_prior_slot_change_one_re_late_channel``
     - a-priori input
     - The 5-RE job ended after 2 REs by the slot number of a 1-RE job with its
       bank READY, then the 96-RE job, ``+samp_after_chan``. The pad RE leaves
       the samples and output beats unpaired, so the latency is not measured
   * - ``top_review_prior_slot_change_one_re_late_channel_one_lane``
     - one lane, a-priori input
     - The same case with the same check
   * - ``top_review_prior_two_re_tlast_early_one_re_late_channel``
     - a-priori input
     - A 2-RE prior job ended after its first RE by tlast, then a 1-RE job with
       its bank READY and the 96-RE job, ``+latency_limit=200
       +samp_after_chan``
   * - ``top_review_prior_two_re_slot_change_one_re_late_channel``
     - a-priori input
     - The 2-RE job ended after its first RE by the slot number of the 1-RE
       job, then the 96-RE job, ``+samp_after_chan``, the latency not
       measured

Every reset is checked against the Reset section of the interface
specification. ``s_chan_tready``, ``s_samp_tready``, ``m_out_tvalid``,
``pready`` and ``irq`` must be low one time step after ``rst_n`` falls, at
every clock edge while it is low and at the first two edges after it rises.
After the reset, ``irq`` must stay low until IRQ_ENABLE is written, and
``m_out_tvalid`` until an ``s_samp`` beat has been taken. In the first cycle
after every reset an APB access is started and a beat is offered on
``s_chan`` and on ``s_samp``, where the following events allow it.

With ``+idle_zero`` the checker also requires ``m_out_tlast`` and
``m_out_tuser`` to be zero in every cycle in which ``m_out_tvalid`` is low,
from the first reset on. With ``+samp_rate`` the testbench fails when
``s_samp`` takes beats in two consecutive cycles. Both are set in the cases
below.

Specification cases
~~~~~~~~~~~~~~~~~~~

These cases were written against the interface specification for the rules
that the cases above did not reach. Each row names the wrong behaviour that
fails the case. Each case passes on the current RTL, run one at a time with
``make test-NAME``.

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Case
     - Builds
     - Fails when
   * - ``top_frame_mix``
     - default, one lane, hard output, 4-bit LLRs, no 256-QAM
     - A group cut to one beat, a job cut to its first RE whose later samples
       must be dropped as older, a pad RE, a job ending by count, a skipped
       bank, a one-RE job and a second pad RE give a beat, a tlast, a pad
       flag, a zero field, a statistics entry or a status bit other than the
       model's in that build
   * - ``top_frame_chain``
     - default, one lane
     - A pad RE followed by a skip, a pad RE followed by a drop, a slot
       change whose beat carries tlast, or a new job's first beat after a
       drop past beat 31 of the last group is handled otherwise than the
       Framing and slot numbers rules say
   * - ``top_mod_corners``
     - default, one lane, hard output, 4-bit and 5-bit LLRs, KMAX 2, the
       reduced build of ``top_small``
     - K at 1, 2, 3, 7, 8, 31, 32 and KMAX, QPSK beside 256-QAM (64-QAM
       without 256-QAM) in one vector, and the narrow flag on both sides of
       its threshold give other LLRs or hard bits than the model
   * - ``top_build_limits``
     - default, reduced build, 65,536 groups a bank
       (``top_build_limits_groups_max``)
     - A commit of K at KMAX is refused or one above it is accepted, in
       the reduced build SUBCARRIERS one above GROUP_SIZE x GROUPS_PER_BANK
       is accepted, or BUILD reads other than the build, which at 65,536
       groups is 0 in bits 31 to 16
   * - ``top_stat_push_pop``
     - default
     - A STAT_POP write or a STAT_JOB read that completes at the edge that
       enters a job's statistics entry, at an empty FIFO, with three and
       with four entries, and with eight, gives other entries, STATS_VALID,
       ``STATS_OVF`` or ``irq`` than the model, which takes the access
       before the entry. A full FIFO with a pop must take the entry without
       ``STATS_OVF``, and one with a read must drop it and set ``STATS_OVF``
   * - ``top_bank_release``
     - default
     - For ten jobs whose first two beats wait in the ``s_chan`` stage for
       the bank of the job two before, a STATUS read shows that bank FREE in
       a cycle other than the one before ``s_chan_tready`` rises, or other
       than FILL from the rise on
   * - ``top_enable_edges``
     - default
     - A write that sets ENABLE with both stages empty, one that clears it
       with both ports idle and one that sets it with a beat held in each
       stage, each with a beat offered on both ports from the cycle after
       the access, give a ``tready`` or a transfer other than the Input
       stages section fixes in any of 20 cycles around the access
   * - ``top_bank_full``
     - default, reduced build
     - A job of exactly GROUPS_PER_BANK groups (1,024 groups of 4093
       subcarriers in the default build), in each bank, loses or misplaces a
       group or ends with a framing error
   * - ``top_partial_group``
     - default
     - A last group narrower than GROUP_SIZE, 255 symbols or 4,095
       subcarriers (342 groups) give another group index, RE count or tlast
   * - ``top_chan_fields``
     - default
     - The noise or last-group field of any beat but a group's first, channel
       entries of unused antennas or layers, or samples of unused antennas
       change the result. Also runs full-scale channel entries, noise
       0xFFFF and 1, and LLR_SCALE 0
   * - ``top_slot_boundary``
     - default
     - A sample 127 slots behind the READY bank is not dropped, one 128 ahead
       does not discard it, or the comparison fails across the wrap from 255
       to 0
   * - ``top_skip_no_done``
     - default
     - A discarded bank sets ``JOB_DONE``, pushes a statistics entry or
       emits a beat, or ``irq`` does not follow ``JOB_SKIPPED`` alone
   * - ``top_job_id_wrap``
     - default
     - Job ids do not wrap from 255 to 0 on ``m_out``, in JOB_INFO or in
       STAT_JOB, or a STAT_POP write with no byte strobe does not pop
   * - ``top_stat_clip_saturation``
     - default
     - STAT_CLIP of one job of 4095 x 129 REs at K=1, whose 16,904,160
       clipped LLRs exceed 24 bits, does not read 0xFFFFFF
   * - ``top_commit_at_start``
     - default
     - A commit that completes in the cycle in which ``s_chan`` takes a
       job's first beat configures that job instead of the next one, with an
       armed set, without one, and when the commit is refused
   * - ``top_enable_pause``
     - default
     - After a write that clears ENABLE, inside a channel group, inside a
       job and in a write that also commits, either port takes more than
       one beat or a ``tready`` is high from the third edge after the
       access, or a held beat is lost or the commit does not configure the
       next job

Four kinds of line in the event list serve these cases. ``L`` is an access
that completes in the cycle after ``m_out`` takes a given beat. The testbench
holds ``m_out_tready`` low while that beat waits, raises it for one cycle and
starts the access in the same cycle, and fails the test if the two are not
one cycle apart. ``F`` reads STATUS back to back while the first beats of a
job wait for a bank, and checks every read against the cycle in which
``s_chan_tready`` rises. Reads come every second cycle, so a read meets the
FREE cycle in some jobs and falls on both sides of it in the others. The
case alternates the start of the reads and fails unless both kinds occur,
because one kind alone would pass a ``tready`` one cycle early or late. ``G``
writes CTRL and offers the next beats of both streams from the cycle after
the access, and ``U`` cuts an access with a reset in traffic (see Resets in
traffic).

STAT_SAT cannot reach its limit, because a job holds at most 4095 x 255 REs,
fewer than 2^24. The idle, rate, pause and same-cycle commit checks, and those
of the four cases above that use the new lines and of
``top_build_limits_groups_max``, were each seen to fail against a deliberately
wrong expectation in the testbench, the case writer or the model.

Resets in traffic
~~~~~~~~~~~~~~~~~

The ``top_reset_*`` cases assert ``rst_n`` with jobs inside the block. The
case writer runs the model over the traffic ahead of the reset to its end,
restarts it as a fresh block and marks the reset in both files. The
testbench waits for the state that the case names and fails the test if the
state is not met when ``rst_n`` falls.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - State when ``rst_n`` falls
   * - ``top_reset_chan``
     - ``s_chan`` 12 beats into group 1 of a job, and the previous group's last
       beat taken within the last 32 cycles, so the QR unit holds a group. The
       previous job's channel is complete and its samples are offered
   * - ``top_reset_samp``
     - ``s_samp`` in the middle of a 240-RE job at K=32. ``m_out`` is held low
       from the job's 60th RE until ``s_samp`` has been refused for 32 cycles
       with a beat waiting on ``m_out``, so the block is full. Run on two lanes
       and on one (``top_reset_samp_one_lane``)
   * - ``top_reset_stats``
     - Three entries in the statistics FIFO, ``irq`` high from ``JOB_DONE``,
       a 96-RE job after its 80th RE, and the next job's channel
   * - ``top_reset_held``
     - Two beats of a two-beat job taken on ``s_chan`` while the previous
       job was open, before any sample, so both wait in the input stage for
       their bank. Then, in a second phase, ``s_samp`` held as in
       ``top_reset_samp``, so a sample waits in its input stage
   * - ``top_reset_access_traffic``
     - Four times a 240-RE job at K=32 with ``m_out`` held as in
       ``top_reset_samp``, so both lanes hold vectors, and the next job's
       channel. ``rst_n`` falls in the setup phase of a CFG1 write that is
       held, in the access phase of a commit that is dropped, in the access
       phase of a JOB_INFO read that is held and in the setup phase of a
       pop that is dropped. A held access must complete once after the
       reset with the value of the reset state, a dropped one must change
       nothing, and the access after it starts in the first cycle after the
       reset
   * - ``top_reset_access_qr``
     - Eight jobs of one to three groups whose channel is complete and whose
       first sample is offered. ``rst_n`` falls 3 to 32 cycles after the
       job's last ``s_chan`` beat, and the first sample must still be
       refused then, with no sample of the job taken. That beat left the
       ``s_chan`` stage by the cycle after it was taken, because no group is
       padded and the job's bank is FILL, and ``s_samp`` takes a job's first
       sample only once its bank is READY, which needs the QR unit to have
       written the last group. So the last group is past the stage and not
       yet in the store, and no RE of the job is in the block
   * - ``top_reset_access_chan_stage``
     - Four times a 240-RE job at K=32 whose samples stream, the next job's
       channel in the other bank and the first two beats of a third job
       taken. ``rst_n`` falls after ``s_chan`` has refused the third job's
       third beat for 32 cycles. ENABLE and CONFIGURED are set and no group
       is padded, so only a full stage refuses a beat, and both beats wait
       in it for bank 0. The first job is cut after its 20th and 100th RE,
       and twice with ``m_out`` held as in ``top_reset_samp`` from its 60th
       and 40th RE
   * - ``top_reset_access_enable_held``
     - Four times ENABLE cleared inside a job, with the next beat of each
       stream offered from the cycle after the write. Each port must take
       that beat in the next cycle and no beat after it, as in
       ``top_enable_edges``, so one beat waits in each stage until ENABLE
       is set. ``rst_n`` falls 20 cycles after the write, while the lanes
       work on the REs taken before it, or 420 cycles after it with the
       rest of the block idle. The held ``s_chan`` beat is beat 5, 40 or 70
       of the next job's channel or its last beat

The last three cases cut accesses as ``top_reset_access_traffic`` does.
``top_reset_access_qr`` cuts reads and writes, held and dropped, in both
phases, and the other two cases do so between them. In their states the
testbench also fails the test when a stream beat is taken between the check
of the state and the fall of ``rst_n``.

Before the reset, ``m_out`` beats must follow the model's stream for that
traffic. At the reset, the testbench drops the stimulus beats not yet taken
and the expected beats that did not leave. After it, every ``m_out`` beat
must carry the job id of a job started after the reset and match the model
bit for bit, and register reads check that the control registers, the
configuration sets, JOB_INFO and the statistics FIFO are back at their reset
values. The sources then carry on where they stopped. Samples of the old
jobs are dropped by the slot rule, and in ``top_reset_chan`` the interrupted
channel group is taken as the first group of a new job and realigned by
``tlast``. After each reset of the last three cases, every readable register
is read and two new jobs are run.

Each of these checks was seen to fail once against a deliberately wrong
expectation in the testbench or the case writer. The last three cases fail
when the case writer keeps JOB_INFO through the reset (the reads after it)
and when it keeps counting job ids across the reset (the first ``m_out``
beat after it). Their state checks fail on a reset 300 cycles after the
channel, by which time the job's samples have been taken, on a clear of
ENABLE with no sample offered, and on a wait for 4,000 cycles of ``s_chan``
refusal, longer than the first job keeps its bank.

Register accesses in traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the ``top_apb_*`` cases the register reads are taken while jobs stream,
so the model cannot give their values. With ``+reg_check`` the checker
``tb_top_reg_checker`` follows the registers from every completed APB
transfer and from the handshakes of the three streams, as the interface
specification fixes them, and checks every read that completes, from the
event list or from the background. For each job the case writer lists the
``s_chan`` beat that starts it, whether a set was armed then, the beats that
bound its bank states and its statistics entry, all taken from the model.

Where the specification gives the cycle, the read must match it exactly:
ID, BUILD, CTRL, the shadow set, IRQ_ENABLE, COMMIT_ERR, JOB_INFO, ARMED,
CONFIGURED, ``CFG_TAKEN`` and ``COMMIT_ERR`` in IRQ_STATUS, and ``pslverr``
with a zero read on every unmapped or misaligned address. ``irq`` is checked
in every cycle against the sticky bits and the enables, and
``s_chan_tready`` and ``s_samp_tready`` may be high only in a cycle that
follows one with ENABLE (and CONFIGURED for ``s_chan``) set. Where the
specification leaves the cycle open, either value is accepted inside a window.
``JOB_DONE``, STATS_VALID and the new head of the statistics FIFO must appear
exactly in the cycle that the interface specification gives
(``+done_delay``, 2 edges after the handshake of the job's last ``m_out``
beat as the checker counts). A pop is issued only while the head is known. The state of each bank must move forward through
FREE, FILL, READY and READ within these bounds on the state of the job that
uses it, taken from the handshakes before the read:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Handshake
     - Bound on the bank state of the job
   * - Third ``s_chan`` beat of the job taken
     - At least FILL, because the stage holds two beats
   * - First ``s_samp`` beat of the job taken
     - At least READY
   * - First ``m_out`` beat of the job taken
     - At least READ
   * - Last ``m_out`` beat of the job taken
     - FREE or a later job
   * - First ``s_chan`` beat of the job not yet taken
     - At most FREE, before the job
   * - Last ``s_chan`` beat of the job not yet taken
     - At most FILL
   * - First ``s_samp`` beat of the job not yet taken
     - At most READY
   * - Last ``s_samp`` beat of the job not yet taken
     - At most READ

The event list has four more kinds of line for these cases. ``P`` is a write
that waits for the earlier ``s_chan`` beats but not for the earlier
samples, so it lands while a job runs. ``V`` is a read checked by the
checker only. ``A`` is an access that completes in the cycle in which the
port takes the first ``s_chan`` beat of a job. The testbench waits until
``s_chan_tready`` has been high for three idle cycles, offers the beat and
starts the access at the same falling edge, and fails the test if the two do
not complete together. ``Z`` asserts ``rst_n`` in the setup or the access
phase of an access, which the requester either holds until ``pready`` or
drops at the next falling edge. A held access must complete within 8 cycles
of the release (``+release_limit``). With ``+bg_pct`` the testbench starts
random accesses in idle bus cycles, ``+bg_error_pct`` of them to unmapped
and misaligned addresses with data that would disable, commit, clear or pop
if decoded, and with ``+bg_pop`` pops the statistics FIFO. The other
background accesses read every readable register and write the read-only
registers, and CTRL, IRQ_STATUS, IRQ_ENABLE and the shadow set without the
strobes of the bytes that hold their fields, which must change nothing. At
the end the testbench empties the FIFO, and every entry must have been read.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Stimulus
   * - ``top_apb_read_traffic``
     - Six overlapping jobs with random gaps and ``m_out`` backpressure, a
       refused commit, and background reads of every readable register with
       pops. Run on two lanes, on one (``top_apb_read_traffic_one_lane``) and
       on the hard-output build (``top_apb_read_traffic_hard``)
   * - ``top_apb_error_traffic``
     - The same jobs in another order, with most background accesses and a
       listed write in each job going to unmapped and misaligned addresses,
       among them 0x009 to 0x00B, 0x011, 0x015, 0x021 and 0x04D, and writes to
       the read-only registers
   * - ``top_apb_cfg_traffic``
     - Seven jobs. The next set is written and committed while a job runs. At
       job starts the port takes the first beat in the cycle of a shadow write,
       of a commit (the job takes the armed set and the commit arms the next
       job), of a clear of ``CFG_TAKEN`` with and without an armed set, and of
       reads of STATUS and JOB_INFO, which must show the state before the start.
       ENABLE is cleared for four reads and set again while samples stream
   * - ``top_apb_cfg_held``
     - A slow first job (``m_out`` ready in 10% of cycles) keeps bank 0, so
       the first beat of job 2 waits in the ``s_chan`` stage. The port takes
       it in the cycle of a commit, and a second commit follows while it
       waits. Job 2 must run with the set armed before its start and job 3
       with the second commit, and JOB_INFO must show job 2 while its beat
       waits. ``+reg_trace`` prints the reads, which show bank 0 held by job 0
       for about a thousand cycles after job 2 started
   * - ``top_apb_irq_traffic``
     - Six jobs with ``irq`` masked, cleared and unmasked while they run, a
       refused commit under traffic, a clear of ``CFG_TAKEN`` and ``JOB_DONE``
       in the cycle that sets ``CFG_TAKEN``, and IRQ_ENABLE writes that mask
       and unmask ``CFG_TAKEN`` in the cycle that sets it
   * - ``top_apb_reset_access``
     - Resets with the block idle between jobs: a commit dropped in its setup
       phase, a JOB_INFO read and a commit held from the access phase, a
       CFG1 write held from the setup phase and a pop dropped in its access
       phase. The block must come out in its reset state, apply a held access
       once after the reset and run the next job. Each held access completed
       in the fourth cycle after ``rst_n`` rose

Each new check was seen to fail against a deliberately wrong expectation: a
clear that wins over a set in the same cycle, a commit that arms the job
starting in its cycle, a read that sees a job start in the cycle of the
handshake, a commit that reaches a job whose first beat waits in the stage,
swapped banks, ready signals that follow ENABLE without their cycle of delay,
a CTRL write applied without the strobe of its byte, misaligned addresses
taken as mapped, a dropped access applied after the reset, ``irq`` without
its enables and a wrong statistics count. With ``JOB_DONE`` and the statistics
entry expected one cycle early (``+done_delay=1``), ``top_apb_read_traffic``
and ``top_apb_irq_traffic`` fail.

Proofs
------

``make formal`` runs the SymbiYosys proofs. Each proved property is written a
second time as concurrent SVA and runs in simulation.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Proof
     - Property
     - Result
   * - ``sorter``
     - The output is exactly the K smallest inputs by key, sorted, with nothing lost or duplicated (KMAX 4, 4-bit key)
     - Proved by k-induction, depth 16, for 2 and 4 children a parent. In the a-priori input build proved for 2 children a parent (A-priori input build)
   * - ``rank``
     - The rank sort of the a-priori input build's sorter alone, at the 8 entries of 4 children a parent: every position taken by exactly one entry, the output sorted by key, and the output a permutation of the input (4-bit key, 2 payload bits)
     - Proved by k-induction, depth 4, every input free in every cycle (A-priori input build)
   * - ``reorder``
     - Results leave in input order, nothing is lost or duplicated, and each leaves within 18 cycles of acceptance (2 lanes, result FIFOs of 2, lane latency up to 3, output ready at least every 2 cycles)
     - Proved by k-induction, depth 24
   * - ``config``
     - A bank's descriptor is written only at its job start on a FREE bank and stays unchanged through FILL, READY and READ. The rotation unit starts each job with the descriptor written at that job's start. Bank states change only as specified. The QR unit writes only into a FILL bank, the rotation unit reads only a READ bank and frees only a READY or READ bank, and its starts and skips alternate between the banks (channel framing, ingest, matrix store and rotation unit, 2 groups a bank)
     - All 12 proved without a depth limit. 8 by PDR, the 3 of the read side by PDR with a free ingest, the write property by k-induction, depth 4, with a free rotation unit

The configuration proof runs in three tasks. The eight properties that involve
both sides of the matrix store are proved by PDR on the whole harness
(``config.prove``). The three properties of the read side are proved by PDR
with the ingest replaced by free inputs (``config.prove_read``), and the write
property by k-induction at depth 4 with the rotation unit replaced by free
inputs (``config.prove_fill``). A free side covers every behaviour of its
unit, because the store takes a start only on a FREE bank, a close or a write
only on a FILL bank, and a rotation start or a free only on a READY or READ
bank, so a property of the other side that holds with free inputs also holds
with the real unit. ``config.bmc`` checks all properties and invariants on the
whole harness to depth 48. On the shared build machine the four tasks took
2.6, 1.2, 0.3 and 5.2 minutes. The harness connects the framing unit straight
to the ingest, as if the ``s_chan`` stage held no beat, because the stage only
delays the beats and their marks. Its configuration carries no NOISE_EXP and
no 1024-QAM code, as the register file of a build without 1024-QAM gives it,
because the store of that build keeps neither.

The split proofs also prove the invariants below, each as an assertion of its
own. The read side closes with the free ingest alone, and the write property
closes only with the fill-side invariants.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Invariant
     - Statement
   * - ``a_fill_bank_next``, ``a_read_bank_next``
     - The next bank of the ingest is the other bank from its last start, and that of the rotation unit the other bank from its last start or skip
   * - ``a_fill_owned``
     - A FILL bank that is not closed belongs either to the open ingest job or to its pending close, and no other bank has either
   * - ``a_tags_owned``
     - In a FILL bank the written count plus the tags in the QR queue equals the groups the QR unit has taken since the job start, and no other bank has a queued tag
   * - ``a_groups_sent``
     - Those taken groups plus the group ends in the ingest output skid equal the groups the job has sent (the open job's group count, the pending close's count or the closed count), modulo 2^10 as the ingest counts
   * - ``a_qr_queue``, ``a_skid_order``
     - The harness's queue in place of the QR unit holds at most its depth, and the skid holds its second entry only behind a valid first
   * - ``a_ingest_idle``, ``a_ingest_pad``, ``a_ingest_switch``
     - Without an open job the ingest is at beat 0 of group 0. Padding runs only inside an open group, and a slot change pads
   * - ``a_read_owned``
     - A READ bank belongs either to the open rotation job or to a job that has ended and whose last vector has not left, and no other bank has either
   * - ``a_free_done``
     - A READ bank is freed only after its job has ended

The invariants name these signals besides the ports: the job state of the
ingest (``job_open_q``, ``job_bank_q``, ``next_bank_q``, ``group_q``,
``beat_q``, ``pad_q``, ``switch_q``) and its output skid
(``out_valid_q``, ``skid_valid_q``, the beat and bank fields of
``skid_data_q``), ``closed_q`` and ``groups_q`` of each store bank, and the
job state of the rotation unit (``job_open_q``, ``job_bank_q``,
``next_bank_q``). ``formal_sim_config`` runs the properties and the invariants
as concurrent SVA under random traffic.

Mutant ``m05`` is proved by a SymbiYosys miter of the original and the mutated
level element instead of eqy, one task for each real level from 2 on in each
build (levels 2, 4 and 6, and 2 to 14 in the 8-layer builds, where the
elements of layers 4 to 7 have a fourth cancellation stage). The mutant
copies the stage parameters also on non-first beats and while an idle stage
holds a first flag, and these copies differ from the original only when a
vector opens without a first beat. The lane never sends one, because the root
counter and every sorter output are reset with the element and start each
vector with a first beat, so the miter applies that framing to its inputs. PDR
proves that the axis stage reads equal parameters in both whenever a valid beat
reads them, and the mutated line writes no other state. An earlier eqy run had
reported a difference on ``mul_w`` after a reset with beats in flight. It had
matched the cancel unit's copy of the first flag, which cut the framing off the
partition, so the solver could send a non-first beat straight after the reset.
Without the cut, PDR had not settled the multiplier partitions after 15
minutes.

1024-QAM build
--------------

The tests of the 1024-QAM build run the unit and top-level testbenches with
``QAM1024=1``, apart from ``regs_q1024``, ``regs_q1024_small`` and
``top_cfg3``, which check CFG3, BUILD1 and the refusals in builds without
it. The expected values come from the reference model with ``qam1024`` set
in its build, from the floating-point and exhaustive checks in ``dv/model``
and, for the sorters, from the sort in the testbench. One test of the build
is known to fail, ``model_llr_1024`` (see Known failing tests below).

Reference model
~~~~~~~~~~~~~~~

``anp_model.py`` applies every rule of the 1024-QAM build of the interface
specification when its build has ``qam1024`` set, and ``gen_case.py --build
QAM1024=1`` sets it for the top-level cases. ``anp_vec.py`` holds the same
arithmetic on arrays for the checks that need many vectors. The model's own
checks of the build are:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Check
     - What it checks
   * - ``model_independent``
     - Besides its default-build checks, the QR of 500 groups with noise
       exponents and mixed modulations within the accuracy bound, with
       noise-scale exponents in 1 to 49 and PED units in 0 to 15, the labels
       of all 1,024 points against TS 38.211 clause 5.1.7 in both bit orders
       and in slots ``10l + b``, the ``m_out`` layout of 40 slots, CFG3, BUILD1
       and COMMIT_ERR bits 8 and 9 in both builds, equality with an exhaustive
       fixed-point ML search on 1 and 2 layers at K=32, and LLRs at NOISE_EXP
       0 and at the largest exponent that fits, which must agree within 1 for
       at least 90% of the unclipped LLRs
   * - ``model_correlated_1024``
     - On the noise-free correlated 4x4 channel of design review case 20, the
       vectorized model with 23-bit z and u detects the sent symbols at K=16 and 32 as the
       floating-point K-best does, and the same search with 22-bit z and u
       does not
   * - ``model_llr_1024``
     - Unclipped LLRs at 45 dB against floating-point max-log over the same
       final list, within 1.5 natural units plus 1%, 2,000 vectors in each of
       four cases. Known failing
   * - ``make accuracy-1024``
     - Not a test. The bit error rate of the model against a floating-point
       K-best, target 0.3 dB. It takes about 13 minutes on three cores and is
       not part of the per-landing run

Unit tests
~~~~~~~~~~

Each unit test of the build runs in the testbench of its unit, as in the
default build. The rotation generator draws 1024-QAM layers, noise exponents
and PED units. The level element and lane tests have layers that are mostly
1024-QAM and QPSK, mixed within a vector, with PED units of every value from
0 to 15. Half of their diagonals are small enough that a large PED unit
leaves the nearest children below saturation, and in a quarter of the vectors
of the real-level element tests the imaginary observation sits at its limit,
which drives the carried residual into its 23-bit saturation.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``regs_q1024``
     - Default build. BUILD1 reads 0, CFG3 reads back, COMMIT_ERR bit 8 for
       Q1024 on a used layer and bit 9 for NOISE_EXP, alone and beside other
       reasons, no reason for Q1024 on unused layers, and refusals that keep
       the armed and active sets
   * - ``regs_q1024_small``
     - The same sequence in the reduced register build without 256-QAM, where
       MODn = 3 under a Q1024 bit gives bits 3 and 8
   * - ``regs_q1024_qam1024``
     - The same sequence in the 1024-QAM build, where no commit is refused for
       CFG3 and the offered configuration carries code 4 and the noise exponent
   * - ``regs_release_qam1024``
     - A release 1.0 sequence, which writes CFG0 to CFG2 only, with every MODn
       combination at every layer count, gives the release configuration
       (``regs_release`` runs it in the default build)
   * - ``regs_commit_qam1024``
     - The commit reasons of release 1.0 against the testbench's own rule
   * - ``regs_shadow_qam1024``
     - A shadow write after a commit never reaches a job
   * - ``regs_commit_meet_qam1024``
     - Commits, accepted and refused, in the cycle of a job start
   * - ``regs_enable_qam1024``
     - The ingest enable from ENABLE and CONFIGURED
   * - ``regs_reuse_qam1024``
     - Jobs without a new commit reuse the active set, and job ids wrap
   * - ``regs_irq_qam1024``
     - Sticky status bits, masking and write-one-to-clear
   * - ``regs_stats_qam1024``
     - The statistics FIFO when full, empty and with a push and a pop together
   * - ``regs_apb_qam1024``
     - Writes to read-only registers (BUILD1 among them), unmapped addresses
       from 0x038 on, byte strobes (CFG3 among them) and back-to-back
       transfers
   * - ``regs_reset_qam1024``
     - Resets inside transfers, and the reset values, CFG3 0 and BUILD1 1
       among them
   * - ``regs_random_qam1024``
     - Random traffic with any CFG3 value against the testbench's register
       model
   * - ``front_store_q1024``
     - Every entry reads back with its ``ped_unit``, at least 500 of them
       nonzero (``front_store`` checks in the default build that
       ``ped_unit``, ``noise_exp`` and the top modulation bit read as zero)
   * - ``front_rotate_q1024``
     - 60 jobs of the edge case, whose samples at exponent 13 rotate to values
       at and beyond the 23-bit limit of z, per RE against the model
   * - ``front_rotate_stall_q1024``
     - 40 mixed jobs with input valid in 60% and output ready in 25% of cycles,
       and a reset after 400 vectors
   * - ``front_rotate_short_q1024``
     - 120 short jobs that change K and modulation
   * - ``qr_q1024_random``
     - Every layer and antenna count, every mix with 1024-QAM on up to three
       used layers and random four-layer mixes with random NOISE_EXP, bit for
       bit against the model and within the accuracy bound
   * - ``qr_q1024_noise``
     - Every NOISE_EXP with noise values from 0 to 0xFFFF, both clamps of the
       PED unit, the ends of the noise-scale exponent, samples at -15 dBFS
       from 20 to 50 dB and rank-deficient channels
   * - ``qr_q1024_zero``
     - Zero channels with noise rows below 256 in A24, weak matrices whose
       only nonzero components are the noise rows
   * - ``qr_q1024_weak``
     - 96 groups, the weak matrices of ``qr_weak`` with 1024-QAM on a used
       layer and every modulation, and noise values with NOISE_EXP from 1 to
       15 that keep the noise rows below 256. Noise rows alone, down to the
       smallest of 2, and every component 255 with noise rows
   * - ``qr_q1024_banks_gaps``
     - 40 groups in alternating banks whose descriptors change after beat 0,
       with input gaps in 30% of cycles and a reset at group 23
   * - ``search_pe_l0_q1024``, ``search_pe_l1_q1024``, ``search_pe_l2_q1024``,
       ``search_pe_l3_q1024``, ``search_pe_l6_q1024``, ``search_pe_l7_q1024``
     - 300 vectors at each of levels 0, 1, 2, 3, 6 and 7, every child block
       against the model
   * - ``search_lane_q1024``, ``search_lane_q1024_s52``
     - 400 vectors each through the lane against the model, with the latency
       at K=16 at most 156 cycles
   * - ``sorter_c4_q1024``, ``sorter_c8_q1024``
     - Every K from 1 to 32 at the 96-bit survivor width, against the sort in
       the testbench
   * - ``back_llr_gen_qam1024``
     - Final lists with all five modulations and 1024-QAM beside each other
       modulation in every layer position, against the model, which the
       generator checks against results it writes from the LLR rules alone
   * - ``back_llr_gen_qam1024_w4``
     - The same with 4-bit LLRs
   * - ``back_llr_gen_qam1024_hard``
     - The same in the hard-only build
   * - ``back_dispatch_qam1024``
     - Two behavioural lanes. Results leave in order with all 40 slots, the
       slots past the 32nd carrying the inverse of the sequence number
   * - ``back_dispatch_qam1024_hard``
     - One lane in the hard-only build
   * - ``back_dispatch_qam1024_macros``
     - Two lanes on the macro models, 1,500 vectors
   * - ``back_out_pack_qam1024``
     - ``m_out`` beats of 40 slots under backpressure and the statistics, with
       a job of 4,000 REs
   * - ``back_out_pack_qam1024_w4``
     - The same with 4-bit LLRs
   * - ``back_out_pack_qam1024_hard``
     - The same in the hard-only build

Top-level tests
~~~~~~~~~~~~~~~

The top-level cases of the build write CFG3 with every configuration. Four of
them run default-build cases (``basic``, ``frame_mix``, ``mod_corners`` and
``apb_read_traffic``) on the 1024-QAM build, where ``frame_mix`` and
``mod_corners`` take 1024-QAM as the largest modulation. The background
accesses of ``top_q1024_apb_read_traffic`` do not reach CFG3 or BUILD1, which
the two ``cfg3`` cases and the register tests cover.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Stimulus
   * - ``top_q1024_random_k16``
     - Three 4x8 jobs of 1024-QAM at K=16, NOISE_EXP 5, 7 and 2 at 36, 40 and
       28 dB, one in bit order 1
   * - ``top_q1024_random_k32``
     - The same at K=32, NOISE_EXP 6, 3 and 1 at 38, 32 and 27 dB
   * - ``top_q1024_k1``
     - K=1 on four 1024-QAM layers and on two layers of 1024-QAM and QPSK
   * - ``top_q1024_k_large``
     - K=32 and 16 on one, two and four layers, where level 0 gives fewer
       candidates than K
   * - ``top_q1024_mixed``
     - 1024-QAM beside QPSK, 16-QAM, 64-QAM and 256-QAM in one vector, in
       both bit orders, and a 1024-QAM layer whose MODn holds 3
   * - ``top_q1024_job_change``
     - Six overlapping jobs that alternate between 1024-QAM and QPSK, each
       committed while the one before runs
   * - ``top_q1024_zero_channel``
     - A zero channel with noise 0 on four layers and on two
   * - ``top_q1024_weak_channel``
     - Six jobs under ``m_out`` ready in 40% of cycles: zero channels with
       noise 1 at NOISE_EXP 15 and noise 300 at 12, and weak channels with
       noise 5000, 20, 40 and 30 at NOISE_EXP 15, 14, 9 and 15, all of which
       keep the noise rows below 256. 1024-QAM beside every other
       modulation, 1 to 4 layers, K from 4 to 32, and samples 60 times the
       channel's scale in the last job
   * - ``top_q1024_rank_deficient``
     - Rank-one channels with noise 0
   * - ``top_q1024_saturated_ped``
     - Samples far outside the grid, and noise 1 at NOISE_EXP 15, whose PED
       unit makes every PED saturate and tie
   * - ``top_q1024_ped_unit``
     - PED units from 1 to the clamp at 15, at 46 to 90 dB with NOISE_EXP 15
       and LLR_SCALE 1, which leaves the LLRs unclipped at the lower SNRs
   * - ``top_q1024_correlated``
     - The channel of design review case 20 at K=16 on 4 antennas and K=32 on
       8, with ``|z|`` of at least 2^21, outside the 22-bit range
   * - ``top_q1024_snr45``
     - 4x8 1024-QAM at 45 dB with samples at -15 dBFS rms, at NOISE_EXP 9 and
       15
   * - ``top_q1024_throughput``
     - 768 REs of 4x8 1024-QAM at K=16 with the issue interval measured and
       every latency at most 200 cycles
   * - ``top_q1024_throughput_paced``
     - The same job with a sample every 4 cycles, which must be taken without
       a stall after the first eighth of the samples
   * - ``top_q1024_latency_late_channel``
     - A 4-RE job followed by a job whose channel is still in the QR unit
       (design review case 18), with every latency at most 200 cycles
   * - ``top_q1024_basic``
     - The ``basic`` case in the 1024-QAM build
   * - ``top_q1024_frame_mix``
     - The ``frame_mix`` case in the 1024-QAM build
   * - ``top_q1024_mod_corners``
     - The ``mod_corners`` case in the 1024-QAM build
   * - ``top_q1024_apb_read_traffic``
     - The ``apb_read_traffic`` case in the 1024-QAM build, with the register
       checker
   * - ``top_q1024_cfg3``
     - CFG3 and BUILD1 reads, writes and byte strobes, and commits with Q1024
       on used and unused layers and with NOISE_EXP, which this build accepts
       (one of them is refused for K = 0), followed by two jobs
   * - ``top_cfg3``
     - The same case in the default build, where BUILD1 reads 0, Q1024 on a
       used layer and NOISE_EXP are refused with COMMIT_ERR bits 8 and 9, and
       the jobs run with the last accepted set

Bound checkers
~~~~~~~~~~~~~~

The bound checkers state the properties below about the build. Those of a
build without ``QAM1024`` show that no 1024-QAM code, noise exponent or PED
unit passes a unit there.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``a_q1024_refused``, ``a_noise_exp_refused`` (register file)
     - After a refused commit, COMMIT_ERR bits 8 and 9 are set exactly when
       the build lacks ``QAM1024`` and the shadow set had Q1024 on a used
       layer or NOISE_EXP not zero
   * - ``a_q1024_refuses``, ``a_noise_exp_refuses`` (register file)
     - Such a commit is refused
   * - ``a_entry_no_ped_unit``, ``a_desc_no_noise_exp``, ``a_desc_no_qam1024`` (matrix store)
     - Without ``QAM1024``, entries read with PED unit 0 and descriptors hold
       neither a noise exponent nor code 4
   * - ``a_ped_unit_zero`` (QR unit)
     - Without ``QAM1024``, every entry is written with PED unit 0
   * - ``a_no_qam1024``, ``a_no_ped_unit`` (rotation unit and level element)
     - Without ``QAM1024``, no vector or layer context carries code 4 or a
       PED unit
   * - ``a_narrow_not_qam1024`` (rotation unit)
     - ``narrow`` is low when the layer at detection index 0 is 1024-QAM
   * - ``a_default_widths`` (search lane)
     - Without ``QAM1024``, every vector the lane takes has each z
       sign-extended from 22 bits, no code above 3 and PED unit 0
   * - ``a_hard_above_zero`` (LLR generator and packer)
     - In a build with 32 slots, hard bits 32 to 39 are zero

Known failing tests
~~~~~~~~~~~~~~~~~~~

The test stays in ``make test`` and is listed in ``dv/known_failing.txt``
and in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``model_llr_1024``
     - At 45 dB, 476, 616, 45 and 4,714 unclipped LLRs of the four cases lie
       outside the tolerance. The precision of the QR column steps causes most
       of them, and in the job with QPSK layers the fewer bits that q and R of
       the 1024-QAM columns keep beside the QPSK columns
   * - ``top_prior_zero_equal``
     - Prior jobs with zero priors give LLRs one code off those of the same
       jobs without priors, from the PED unit that a prior job takes from its
       prior weight
   * - ``top_review_k32_to_k16``
     - 420 to 436 cycles on the first six K=16 vectors after a K=32 job
       (design review case 37)
   * - ``top_review_prior_one_re_k32_to_k16``
     - 254 cycles on the K=16 job after a 1-RE job at K=32, from the same
       rule

Per-landing run
~~~~~~~~~~~~~~~

The per-landing run covers the build as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - For the 1024-QAM build
   * - ``lint``
     - Verilator and slang lint ``QAM1024=1`` as one of the seven builds,
       and ``lint-unread`` checks the unread inputs of its kept units
   * - ``elab``
     - The synthesis front end reads ``QAM1024=1``, and ``elab-refuse``
       requires ``QAM1024=1 QAM256=0`` to stop with its message
   * - ``formal``
     - No proof runs on the build. The configuration proof takes the
       configuration of a build without ``QAM1024``
   * - ``coverage``
     - The tests of the build are not counted. ``make coverage-full`` runs
       every test of the build in Verilator in its own parameter set, and its
       counts join the same points as those of the other builds. The known
       failing test sets no parameter, so both targets run it. Its generator
       stops, so the report lists it with a failed generator step and leaves
       it out of the merge. A failing top-level case of the build fails
       ``make coverage-full``
   * - ``mutants``
     - Rows m34 to m56 lie on the lines of the build, and each unit's
       mutants also run against its tests of the build (Mutants below)
   * - ``test``
     - Every test above, including the known failing one

8-layer build
-------------

Top-level tests
~~~~~~~~~~~~~~~

The testbench takes ``LAYERS_MAX`` and passes it to ``anp_top``. The width of
``m_out``, the layer slots of the output checker, the group length on
``s_chan`` and the QR interval that the reset states use follow from it. The
register checker decodes CFG4 at 0x034, CFG0 bit 3 and CFG3 bits 4 to 7 in
every build and expects BUILD1 bit 1 in the 8-layer build. Its background
accesses to unmapped addresses use 0x038 and 0x03C, and the cases that wrote
0x034 as an unmapped address (``frame_apb``, ``apb_error_traffic`` and
``release_regs``) now use 0x038 or 0x03C.

``gen_case.py --build LAYERS_MAX=8`` sets ``layers_max`` in the model, and the
case files of that build name it in their header. A configuration of 5 to 8
layers writes CFG4, and a case of 1 to 4 layers writes it only where it sets
its fields, so such a case writes the same registers in both builds. Each
case of the build stops unless the model runs it with ``layers_max`` 8.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Stimulus
   * - ``l8_random_k16``
     - One 8x8 job for each modulation from QPSK to the build's largest, 12
       REs each in groups of 3, at 10, 18, 24, 32 and 38 dB, alternating bit
       orders, K=16
   * - ``l8_random_k32``
     - The same at K=32
   * - ``l8_mixed``
     - Three 8x8 jobs in which every vector mixes every modulation of the
       build across its layers, at K=16 and 32, one in bit order 1
   * - ``l8_layers``
     - 5, 6 and 7 layers over as many antennas and over more, and 8 over 8,
       K=16
   * - ``l8_k1_clip``
     - K=1 on 8 layers over 8 antennas and 5 over 6, all of the largest
       modulation. The case writer requires every RE's clip count to be
       that of all its LLRs (64 and 40, or 80 and 50 with 1024-QAM), which
       STAT_CLIP and the clipped flag then show
   * - ``l8_full_rate_k3``, ``l8_full_rate_k4``
     - 192 REs of an 8x8 mixed job with group size 12 and a 6x7 job, both
       channels written ahead of the samples, with ``s_samp`` offered in every
       cycle and ``m_out`` always ready (design review case 19)
   * - ``l8_rank_deficient``
     - Rank-one channels with noise 0 on 8 layers and on 5. Every group must
       have a null column step and one that is not
   * - ``l8_zero_channel``
     - Zero channels with noise 0 on 8 layers and on 6. Every column step must
       be null
   * - ``l8_correlated``
     - The noise-free channel of design review case 20 (see below)
   * - ``l8_job_change``
     - Six overlapping jobs that alternate between 8 and 2 layers, run with
       ``+change_min=8`` and ``m_out`` ready in 25% of cycles. The jobs ahead
       of the second, fourth and fifth change have 112 to 128 REs, because
       the next job's channel spends several hundred cycles in the QR unit
       and shorter jobs leave no vector in flight when it starts
   * - ``l8_frame_group``
     - Groups that end with ``tlast`` at beat 31 and at beat 62, a group of 70
       beats with no ``tlast`` at beat 63, a slot change at beat 50 and a
       last-group flag one group early
   * - ``l8_reset_chan``
     - A reset 12 beats into the second group of an 8-layer job, after which
       the source carries on in mid-group
   * - ``l8_reset_samp``
     - A reset with 8-layer vectors at K=32 held behind ``m_out``
   * - ``layers_commit``
     - Commits with MOD4 to MOD7 written and more layers than the build
       takes (5 to 8 in the default build, 0, 9, 12 and 15 in the 8-layer
       build), each refused with COMMIT_ERR bit 1, then 8 layers over 7
       antennas. The jobs after them run on the armed set
   * - ``l8_basic``
     - Two 8x8 jobs and a 5x6 job at the build's largest modulation and K
   * - ``l8_throughput``
     - 768 REs of 8x8 256-QAM at K=16 in groups of 12
   * - ``l8_throughput_two_jobs``
     - Two such jobs of 192 REs whose 16 channel groups go in back to back
       ahead of the samples
   * - ``l8_latency_4layer``
     - 384 REs of 4x8 256-QAM at K=16 in the 8-layer build
   * - ``same_jobs``
     - Eight overlapping jobs of 1 to 4 layers drawn at random over every
       modulation of the build, K from 1 to 32, group sizes, bit orders and
       LLR scales from 1 to 3, then a 16-QAM job at 40 dB with LLR_SCALE 1
       and a job with saturated PEDs

The case of design review case 20 puts column 0 on antenna 0 alone and each
other column j on antennas 0 and j, with correlation 0.9 to column 0 and its
antenna 0 part turned by -45 degrees. Parallel columns, as the review states
the case, would make the noise-free channel rank one, so that no detector
could find the sent vector. The directed vectors carry S+Si (15+15i, or
31+31i with 1024-QAM) on every layer, and their signs flipped. Of 91 channel
scales from 0.02 to 0.2, the case writer takes the one that gives the largest
``|z|`` without clipping a sample. It stops unless that ``|z|`` lies beyond
the range of one bit less than the build's z (22 bits, or 23 with 1024-QAM)
and inside the build's own, column 0 is taken by the first column step, and
the model's ML candidate and a floating-point zero-forcing detector on the
port values both give the sent symbols while the same search with one bit
less in z and u misses them.

``same_jobs`` is written for the build without the 8-layer option.
``gen_case.py --same-as LAYERS_MAX=8`` then runs the case on the model of the
8-layer build as well and stops unless every register read and every
``m_out`` beat is the same, with the groups padded to 64 beats and the LLRs
and hard bits at the same slots of the wider beat. With a PED unit one bit
coarser for every job of that build, 73 of the 93 beats differ. The same
case and expected file then run in both builds. With ``+case_layers_max=4``
the testbench of the 8-layer build accepts the file, pads each group with
zero beats up to beat 63, which carries ``tlast``, and places the expected
LLRs and hard bits at the slots of its own ``m_out``. For both pairs, the
``s_chan`` beats and expected beats that the testbench builds this way were
written out and found equal to the files that the model of the 8-layer build
writes for the same case.

With ``+measure`` the testbench also prints the mean interval between the
ends of ``s_chan`` groups and the cycles in which ``s_chan`` refused a beat
between the end of the first group and the end of the last. With
``+chan_stall_free`` a refusal there fails the test. In
``top_l8_throughput_two_jobs`` both banks are free and no group is padded,
so only a QR unit slower than one group every 64 cycles can refuse a beat,
and without a refusal the interval comes out at 64 cycles.

.. list-table::
   :header-rows: 1
   :widths: 32 14 54

   * - Test
     - Build
     - Plusargs and what they check
   * - ``top_l8_random_k16`` to ``top_l8_layers_commit``, ``top_l8_frame_mix``, ``top_l8_apb_read_traffic``
     - 8-layer
     - The cases above, and ``frame_mix`` and ``apb_read_traffic`` of the
       default build on 64-beat groups
   * - ``top_l8_basic_one_lane``, ``_hard``, ``_no_qam256``, ``_llr_w4``, ``_kmax4``
     - 8-layer with one other option
     - ``l8_basic`` with ``NUM_LANES=1``, ``SOFT_OUTPUT=0``, ``QAM256=0``,
       ``LLR_W=4`` and ``KMAX=4``
   * - ``top_l8_full_rate_k3``, ``top_l8_full_rate_k4``
     - 8-layer
     - ``+interval_limit=2``. The bound checkers, those of the search
       lane among them, run in every top-level test
   * - ``top_l8_full_rate_k4_one_lane``
     - 8-layer, one lane
     - ``l8_full_rate_k4``, ``+interval_limit=2``
   * - ``top_l8_rate_k2_one_lane``
     - 8-layer, one lane
     - One 480-RE job of 2x4 16-QAM at K=2 in groups of 12 with LLR_SCALE 16
       and its bank READY, ``+interval_limit=2``
   * - ``top_l8_rate_k8``
     - 8-layer
     - One 768-RE job of 8x8 256-QAM at K=8 in groups of 12 with its bank
       READY, ``+interval_limit=2``
   * - ``top_prior_l8_q1024_rate_k8``
     - 8-layer 1024-QAM, a-priori input
     - One 768-RE prior job of 8x8 1024-QAM at K=8 with its bank READY and
       both streams offered in every cycle, ``+interval_limit=2``
   * - ``top_l8_throughput_paced``
     - 8-layer
     - A sample every 4 cycles, ``+interval_limit=4 +stall_free
       +latency_limit=380``
   * - ``top_l8_throughput_two_jobs``
     - 8-layer
     - The same, and ``+chan_stall_free``
   * - ``top_l8_latency_4layer``
     - 8-layer
     - A sample every 4 cycles, ``+stall_free +latency_limit=380``
   * - ``top_same_jobs``, ``top_l8_same_jobs``
     - default, 8-layer
     - One case file, the second with ``+case_layers_max=4``
   * - ``top_q1024_same_jobs``, ``top_l8_q1024_same_jobs``
     - 1024-QAM, both options
     - The same pair with 1024-QAM among the modulations
   * - ``top_layers_commit``
     - default
     - The refusal of 5 to 8 layers
   * - ``top_l8_q1024_random_k16`` to ``top_l8_q1024_rank_deficient``
     - both options
     - ``random_k16``, ``mixed``, ``layers``, ``k1_clip``, ``correlated``,
       ``job_change``, ``frame_group`` and ``rank_deficient`` with 1024-QAM as
       the largest modulation

Every case file of the list was generated with the model of its build and
checked for its own consistency: the header
names the build, each ``m_out`` line has the width of that build, every group
not cut on purpose has 64 beats (32 in the case files of ``same_jobs``), and
the jobs of 5 to 8 layers have LLRs or hard bits in the slots of layers 4 to
7.

Unread inputs
~~~~~~~~~~~~~

``make lint-unread-l8`` runs the check of ``lint-unread`` on the 8-layer
build (``LAYERS_MAX=8``, build ``l8`` of ``lint/unread_inputs.txt``) and the
8-layer 1024-QAM build (``LAYERS_MAX=8 QAM1024=1``, build ``q1024_l8``), both
with two lanes and the units of ``top_small`` kept. It is not part of the
per-landing run because its two elaborations take three times the processor
time of the default, 1024-QAM and ``top_small`` builds of ``lint-unread``,
which would add about 11 minutes of one core to every landing. ``make
lint-unread-l8-full`` adds the optimizer pass, as ``lint-unread-full`` does
for the other builds.

In the 8-layer build the unread bits are those that only 1024-QAM sets or
needs: the PED unit, the top bit of each modulation code, the sign bits of
the 6-bit symbols, the top bit of each 24-bit z half and of ``u_im``, and the
16 hard bits above the 64 label bits. Both builds leave unread the
off-diagonal terms of the layers that a level does not cancel, z at the
imaginary levels, and the results that the chain of QR column steps passes
on to steps that do not read them. Every other input bit of the kept units
is read. None of these bits is a defect of the RTL, and each has a row that
names its build.

Its one complete run, on the RTL and list of commit bc07f80, found three
more groups, the same as in the default build: ``noise_exp`` in the
descriptor that the matrix store receives in the 8-layer build, and the norms
and bias terms of the context that column step 0 receives in both builds.
Their rows were added after that run and checked against its saved results,
and the second run, with these rows on commit 86985f2, was clean.

The optimizer pass on the RTL of commit 81a01a1, run build by build with
``lint/unread_inputs.py --full --build``, failed in the default, 1024-QAM
and ``top_small`` builds on two groups of ``ingest_store_desc`` that the
store gives as zero: ``prior_en``, ``prior_rm`` and ``prior_rf`` without the
a-priori input option, and the modulation of layers 4 to 7 without the
8-layer option. Build ``prior`` showed the second group, ``noise_exp`` and the
norms and bias terms of column step 0. The rows for them were added and
checked against the saved results of these runs. ``make lint-unread-full``
then ran whole on commit 54174c4, whose RTL is the final RTL, and was clean in
every build, with the reduced top of the a-priori input build
(``top_small_prior``) checked beside ``top_small``.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Make target
     - Result
     - Time and memory on cores 2 to 7 at a load average of 40 to 76
   * - ``make lint-unread-l8``
     - clean on commit bc07f80
     - 11.1 minutes, 662 s of processor time, 3.4 GB at most
   * - ``make lint-unread-l8``
     - clean on commit 86985f2
     - 28.1 minutes, 707 s of processor time, 3.3 GB at most, beside a second run of ``lint-unread-l8-full``
   * - ``make lint-unread-l8-full``
     - failed on the RTL and list of commit bc07f80, on the three groups above
     - 34.0 minutes, 2,599 s of processor time, 3.4 GB at most
   * - ``make lint-unread-l8-full``
     - clean on commit 86985f2
     - 61.5 minutes, 3,055 s of processor time, 3.3 GB at most
   * - ``make lint-unread``
     - clean on commit bc07f80
     - 3.0 minutes, 220 s of processor time, 1.8 GB at most
   * - ``make lint-unread``
     - clean on commit 437b4cf
     - 6.5 minutes, 239 s of processor time, 1.8 GB at most
   * - ``make lint-unread``
     - clean with build ``prior`` added, on the RTL of commit 81a01a1
     - 4.5 minutes, 346 s of processor time, 1.4 GB at most, on cores 2 and 3 at a load average of 28
   * - ``lint/unread_inputs.py --full``, one build at a time
     - failed on the RTL and list of commit 81a01a1, on the groups above
     - default 274 s, ``prior`` 402 s, 1024-QAM and ``top_small`` together 477 s of processor time, 0.9 GB at most, on cores 2 and 3

A-priori input build
--------------------

The tests of the a-priori input build run the unit and top-level testbenches
with ``PRIOR_INPUT=1``, alone and with one lane, 4-, 5- and 6-bit LLRs, no
256-QAM, 1024-QAM and 8 layers. ``regs_prior``, ``regs_prior_small``,
``regs_prior_layers8``, ``top_prior_refused`` and ``top_prior_refused_q1024``
run builds without the option, which must refuse PRIOR_EN. Each row below
names where its expected values come from: the reference model with
``prior_input`` set in its build, or an implementation of the rules of the
interface specification (A-priori input build) written in the test generator
or testbench apart from the model. A generator that holds such an
implementation also compares it with the model wherever the model gives the
same value, and stops on a difference. ``top_prior_zero_equal`` fails and is
listed in ``dv/known_failing.txt`` (known issues).

Reference model
~~~~~~~~~~~~~~~

``anp_model.py`` applies every rule of the a-priori input build to a job with
``prior_en`` set, and ``gen_case.py --build PRIOR_INPUT=1`` sets the build for
the top-level cases. ``model_prior`` (``check_prior.py``) checks the model
against references of its own and runs in ``make test``. The findings below
are those of the design review (A-priori input build), which the check's
report numbers 25, 28 and 29 in place of 30, 33 and 34. The figures of its
last run are in ``dv/model/README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - What it checks
   * - Block
     - Every row of the prior framing table, PRIOR_FRAME and its interrupt,
       BUILD1 bit 2, CFG3 bit 12, IRQ_ENABLE bit 7 and COMMIT_ERR bit 10 in
       builds with and without the option, against codes and register values
       written out in the check
   * - Mapping
     - 3,200 random symbol vectors over 1 to 8 layers, every modulation, both
       bit orders and random permutations in four builds. The penalties read
       from the detection-order tables sum to those of the slot labels against
       the clipped codes, and unread slots are zero
   * - MAP
     - 600 vectors each of 2x2 QPSK and 16-QAM at K=32 (narrow flag set),
       zero noise and -3 to 30 dB, LLR_SCALE 1 to 255 and six kinds of
       priors. The first entry of the final list reaches the minimum of an
       exhaustive max-log MAP search with the fixed-point channel metric plus
       the penalties of the slot labels, and its hard bits are those of the
       minimum where it is unique
   * - Finding 33
     - 2x2 16-QAM at K=32 with the narrow flag, a real centre at -0.8 and
       priors of 10 natural units towards -3. The model decides -3, the MAP
       point, which is third in Schnorr-Euchner order
   * - Finding 30
     - 4x4 16-QAM at K=16 and 10 dB, LLR_SCALE 16, priors at 127 equal to the
       sent bits, 400 vectors. No hard bit error, no saturated PED, and every
       extrinsic LLR within the bound of the floating-point extrinsic below
   * - Finding 34
     - 240 vectors on a zero channel with zero noise, in which every
       extrinsic LLR with a counter-hypothesis lies within 1 code of 0, and
       240 vectors on a noise-free diagonal channel with zero noise and priors
       agreeing, opposing or zero at the clip, in which every LLR is the clip
       towards the sent bit
   * - Extrinsic
     - 400 vectors each of 4x4 16-QAM and 64-QAM at K=16, 2x2 16-QAM at
       K=32, 4x8 QPSK at K=8 and 4x4 1024-QAM at K=32 in the 1024-QAM build,
       with Gaussian priors. Every extrinsic LLR before the clip is within its
       bound of the floating-point max-log extrinsic LLR over the same final
       list, which takes the quantized channel, samples and noise and the
       clipped codes. The bound sums the floors of the PED increments, the
       rounding of the penalties and of the output, the QR error and the
       rounding of rm and Wm (``dv/model/README.rst``)
   * - Ranges
     - p, Wm and E over 3,600 groups, realistic ones (-5 to 45 dB,
       LLR_SCALE 4 to 128) and others (zero noise, zero channel, LLR_SCALE 1
       to 255, the 1024-QAM and 8-layer builds). E fits 6 bits, Wm 12 bits,
       ``ped_down`` 0 to 16 and a penalty 14 bits (at most 16,252), and Wm
       is 128 to 256 wherever p does not clamp

The check also prints how far a prior job with zero priors lies from the same
job without priors, which the specification does not require to be equal.

Accuracy
~~~~~~~~

``make accuracy-prior`` runs ``accuracy_prior.py``. It is not a test and is
not part of the per-landing run. It measures prior jobs of the model against a
floating-point K-best with the same K, child caps, narrow rule and metric on
4x4 Rayleigh channels with 16-QAM and 64-QAM at K=16, with Gaussian priors of
the sent bits at a-priori mutual information I_A of 0.5 and 0.9, LLR_SCALE 16,
LLR_CLIP 127 and BIT_ORDER 1. Two checks run first and fail the run on any
difference: the floating-point search with every child and a large K against
an exhaustive max-log MAP search with the same priors (1,000 vectors each of
2x2 QPSK, 2x2 16-QAM and 3x3 QPSK), and the vectorized model of the sweep
against ``detect`` of ``anp_model.py``. The target is 0.3 dB at BER 1e-3 of
the a-posteriori decisions and 0.02 bit of extrinsic mutual information I_E
at that SNR. The loss of the child caps is measured against a floating-point
search that takes every child. The method and the SNRs are in
``dv/model/README.rst``.

.. list-table:: ``make accuracy-prior`` at seed 3
   :header-rows: 1
   :widths: 24 10 24 22 20

   * - Case
     - I_A
     - Model against float at BER 1e-3 (dB)
     - I_E below float (bit)
     - Loss of the caps (dB)
   * - 4x4 16-QAM
     - 0.5
     - 0.00
     - 0.0001
     - 0.00
   * - 4x4 16-QAM
     - 0.9
     - -0.03
     - 0.0003
     - 0.00
   * - 4x4 64-QAM
     - 0.5
     - 0.01
     - 0.0002
     - 0.01
   * - 4x4 64-QAM
     - 0.9
     - 0.01
     - 0.0004
     - 0.02

The target is met in every case, and both checks passed. Two runs took 6.6
and 7.5 minutes with six worker processes on the shared build machine. Only
LLR_SCALE 16 was measured against the target (known issues).

Unit tests
~~~~~~~~~~

Each unit test of the build runs in the testbench of its unit, as in the
default build, and the unit's bound checker runs in every one of them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks, and where the expected values come from
   * - ``regs_prior``, ``regs_prior_small``, ``regs_prior_layers8``
     - Builds without the option (default, the reduced register build and
       ``LAYERS_MAX=8``). BUILD1 bit 2 reads 0, CFG3 bit 12 and IRQ_ENABLE
       bit 7 read back, a commit with PRIOR_EN is refused with COMMIT_ERR bit
       10 alone and beside other reasons, PRIOR_FRAME never sets, and the
       configuration carries no prior fields. Expected values from the
       testbench's register model
   * - ``regs_prior_prior``, ``_llr6``, ``_qam1024``, ``_layers8``
     - The same sequence in the prior build. The rm and f of the committed
       configuration for every LLR_SCALE from 1 to 255 against a table that
       the testbench computes in floating point, LLR_SCALE 0 with PRIOR_EN
       refused with bit 10, a job that starts in the cycle after the commit
       that changes LLR_SCALE takes the new rm and f, and PRIOR_FRAME sets,
       masks and clears as a sticky bit, and a pulse in the cycle of its
       clear keeps it set
   * - ``regs_commit_prior``, ``regs_shadow_prior``, ``regs_commit_meet_prior``, ``regs_irq_prior``, ``regs_apb_prior``, ``regs_reset_prior``, ``regs_q1024_prior``, ``regs_layers_prior``, ``regs_release_prior``
     - The register tests of the default build run in the prior build,
       against the testbench's register model
   * - ``regs_random_prior``, ``_qam1024``, ``_layers8``
     - Random traffic with PRIOR_EN and PRIOR_FRAME pulses against the
       register model. The test fails with fewer than 10 accepted commits
       with PRIOR_EN or 10 PRIOR_FRAME events
   * - ``front_store_prior``, ``_q1024``, ``_l8``
     - The RAM word is 1,576 bits (3,624 in the 8-layer build), and every
       entry reads back with its ``ped_unit``, ``ped_down`` and prior weight,
       at least 500 of them with prior fields. Against the written entries
   * - ``qr_prior``, ``_q1024``, ``_l8``, ``_l8_q1024``
     - Groups with and without priors, among them zero channels, zero noise,
       noise 1, full-scale channels and weak matrices, with LLR_SCALE 1 to
       255, every NOISE_EXP in the 1024-QAM build and 4, 5 and 8 layers in
       the 8-layer builds. Entries bit for bit against the model. The
       generator computes the PED unit, ``ped_down``, Wm and noise scale of
       every prior group from the specification, compares them with the
       model's, and requires each Wm of 32 to 4,094 to lie within 2^-4 of
       16 / LLR_SCALE natural units computed in floating point from the
       noise scale. Groups without priors keep the rule of their build
   * - ``qr_prior_banks_gaps``
     - 60 groups, about half of them with priors, in alternating banks whose
       descriptors change after beat 0, with input gaps in 30% of cycles and a
       reset at group 29
   * - ``front_rotate_prior``, ``_slow``, ``_fast``, ``_short``, ``_edge``
     - Prior jobs beside jobs without priors, with ``s_prior`` offered in
       90%, 20%, 100%, 100% and 70% of cycles and ``s_samp`` in 90%, 95%,
       20%, 100% and 90%, so that either stream holds back the other, and a
       reset in ``_fast``. Prior groups take random weights up to 4,095 and
       PED units from -16 to 15, and ``_edge`` the largest penalty. The prior
       source plants every framing case: an early ``tlast``, a ``tlast`` on a
       middle beat, too few beats, a last beat without ``tlast``, extra beats,
       beats of an older slot, no beats, only as many beats as the samples of
       a job cut short, and beats sent for a job without priors. z against
       the model. The prior framing, the clip of the codes and the
       detection-order signs and penalties are written in the generator from
       the specification, which also counts the PRIOR_FRAME pulses
   * - ``front_rotate_prior_llr4``, ``_q1024``, ``_edge_q1024``, ``_l8``, ``_l8_q1024``
     - The same with 4-bit LLRs, with 1024-QAM and with 8 layers, with a
       reset in ``_l8``
   * - ``front_rotate_prior_rate``, ``_rate_l8``, ``_rate_l8_q1024``
     - Long clean prior jobs with both streams offered in every cycle. One
       RE every 2 cycles, as ``front_rotate_rate`` requires, and the first
       vector 9 cycles after its sample, the figure of the default build
   * - ``front_prior_map``, ``_q1024``, ``_l8``, ``_l8_q1024``, ``_llr4``
     - The prior mapper alone, in the default, 1024-QAM, 8-layer, 8-layer
       1024-QAM and 4-bit LLR builds. 400 jobs of 1 to 8 REs with random
       layer counts, modulations, permutations, bit orders, LLR_CLIP and
       prior weights (edge values among them), as prior jobs, jobs without
       priors and pad REs, with codes over the full range, inside the clip,
       at the edges or zero. One RE every 2 cycles with random gaps, and
       random inputs in idle cycles. Signs and penalties in detection order
       against the model's mapping of the clipped codes
   * - ``search_pe_l0_prior`` to ``search_pe_l7_prior``, ``search_pe_l2_prior_s2``
     - 300 vectors at each level of the default size, with signed PED units
       from -16 to 15, penalties up to 16,252, saturated parents and tables,
       and jobs without priors beside them. The expected children, with the
       penalty table, the child PED and the narrow rule at level 2, are
       formed in the generator from the specification, on the residual,
       Schnorr-Euchner order and labels of the model, and compared with the
       model's children
   * - ``search_pe_*_prior_q1024``, ``_no_qam256``, ``_l8``, ``_l8_q1024``
     - The same at levels 0, 1, 2, 3, 6 and 7 with 1024-QAM, 2 and 3 without
       256-QAM, 0, 2, 8, 9, 14 and 15 with 8 layers, and 14 and 15 with both
   * - ``rank_sort_16``, ``rank_sort_8``, ``rank_sort_4_l8_q1024``
     - 20,000 blocks of 16, 8 and 4 entries at the survivor widths, back to
       back and with gaps, keys drawn so that at least a quarter of the blocks
       hold ties. Every output block against a stable sort in the testbench,
       2 cycles after its input
   * - ``sorter_c2_prior``, ``sorter_c4_prior``, ``sorter_c8_prior``, ``sorter_kmax4_prior``, ``sorter_c8_prior_l8_q1024``
     - The survivor sorter of the prior build, whose halves arrive unsorted
       in three of four blocks, for every K from 1 to KMAX, against the sort
       in the testbench
   * - ``search_lane_prior_s121``, ``_s122``
     - 400 vectors through the lane, four in five of them prior jobs with
       random signed PED units and penalties. Final lists against the
       model's search with priors, which a second search written in the
       generator from the specification must equal on every vector. The
       latency at K=16 must be at most 164 cycles
   * - ``search_lane_prior_k3``, ``_k4``
     - 300 vectors at K=3 and K=4 with no gap between vectors
   * - ``search_lane_prior_narrow``
     - 300 vectors of 2 layers with a QPSK top layer at K of 8 and more, so
       that level 2 of a prior job keeps the 2 first of its 4 children
   * - ``search_lane_prior_no_qam256``, ``_q1024``, ``_l8``, ``_l8_k4``, ``_l8_q1024``
     - The same with the other build options, the 8-layer lanes within their
       324-cycle budget
   * - ``back_llr_gen_prior``, ``_w4``, ``_no_qam256``, ``_qam1024``
     - Final lists of the LLR generator tests, three in four with priors that
       agree with the first entry, oppose it, are zero, small or mixed, and
       noise in the slots that the vector does not read. Extrinsic LLRs, hard
       bits, saturated flag and clip count against the extrinsic rule
       written in the generator from the specification. Vectors without
       priors, and prior vectors with zero priors and no counter-hypothesis
       at 0xFFFF, must also equal the model's LLR rule
   * - ``back_llr_gen_prior_l8``, ``_l8_qam1024_w4``
     - The same in the 8-layer builds, with at least 8 vectors whose every
       slot is clipped
   * - ``back_dispatch_prior``, ``_one_lane``, ``_no_qam256_w4``, ``_qam1024``, ``_l8``
     - Behavioural lanes that stop for 1,000 cycles, so that the per-lane
       prior FIFO fills to its depth. The output is held ready during the
       stop, so that the result FIFOs drain and every credit goes to a
       stopped lane. Each lane must take the priors of its own vector, and
       every prior FIFO read must return the codes written with that lane's
       vector, in order and in the slots the build keeps. The test fails
       unless the prior FIFO of every lane was full and the FIFOs were read
       in consecutive cycles and beside a write
   * - ``back_dispatch_prior_macros``, ``_l8_qam1024_macros``
     - The same on the RAM macro models, 1,500 and 2,000 vectors

Top-level tests
~~~~~~~~~~~~~~~

The testbench takes ``PRIOR_INPUT`` and drives ``s_prior`` from the ``B``
lines of the stimulus with a driver of its own, with random gaps
(``+prior_gap_pct``) or one beat every N cycles (``+prior_period``, and
``+samp_period`` for ``s_samp``). The checks below run in the top-level
tests of every build, the last one in the tests with ``+reg_check``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Fails when
   * - ``s_prior`` rate
     - ``s_prior`` takes beats in two consecutive cycles
   * - ``s_prior`` in a build without the option
     - ``s_prior_tready`` is not low in any cycle. With ``+prior_noise``
       ``s_prior_tvalid`` toggles at random with random data there
   * - Reset
     - ``s_prior_tready`` is high one time step after ``rst_n`` falls, at an
       edge while it is low or at one of the first two edges after it rises
   * - Combinational path
     - ``s_prior_tready`` changes at a time other than that of a rising edge
   * - Register checker (``+reg_check``)
     - ``s_prior_tready`` is high in a cycle that does not follow one with
       ENABLE set, or at all in a build without the option, or BUILD1 bit 2
       does not give the build

With ``+measure`` a vector of a prior job counts as taken when the later of
its ``s_samp`` and ``s_prior`` beats is taken, so its latency runs from that
beat. When every sample of a case has its ``s_prior`` beat, ``+interval_limit``
also holds for the mean interval of these REs (``prior_re_interval_cycles``).
The testbench also prints the ``s_prior`` stall cycles, and
``+stall_free`` fails the test when either stream is refused after the first
eighth of its beats. ``+samp_delay=N`` and ``+prior_delay=N`` put each stream
on a fixed schedule of one beat every ``+samp_period`` or ``+prior_period``
cycles from its first beat, which is held back N cycles, so that a refused
beat does not move the beats behind it and the two streams keep their phase.
With ``+schedule_slip`` each cycle in which a beat is refused moves the rest of
its stream's schedule back by one cycle instead. A stream paced at the rate of
its stage (one beat every 2 cycles) needs this, because a beat refused at the
job start would otherwise leave it late for the rest of the job, and a late
stream offers its beats in consecutive cycles, which the stage refuses every
other time.
The testbench then prints how many cycles each RE's ``s_prior`` beat was taken
ahead of its ``s_samp`` beat (``prior_lead``). The ``Y`` line of a reset in
traffic also waits for a given number of ``s_prior`` beats.

Every expected beat, register read and statistics entry of a case comes from
the model of its build, and each case of the build stops unless the model
runs it with ``prior_input`` set. Where a case exists for a property of its
stimulus, the case writer measures that property on the model and stops with
an error when it is not met:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Property asserted by the case writer
   * - ``prior_converged``
     - The model's hard bits of the first job are the sent bits
   * - ``prior_converged_4x4``
     - The model's hard bits of both jobs are the sent bits, and no final
       list holds an entry at PED 0xFFFF
   * - ``prior_frame_count``
     - PRIOR_FRAME is clear after the beats that follow the cleared error
       are dropped
   * - ``prior_zero_channel``
     - Every extrinsic LLR of the first three jobs, whose final lists hold
       every candidate, is 0
   * - ``prior_noise_free``
     - Every LLR of a slot that the job reads is at the clip
   * - ``prior_narrow``
     - The model decides -3 on the real axis of both layers of the first job

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Stimulus
   * - ``top_prior_basic``
     - A 4x8 job of the build's largest modulation, 64-QAM, 16-QAM and QPSK
       at K=16 with Gaussian priors (I_A 0.9), a 16-QAM job without priors and a 2x4 job at K=32
       with priors equal to the sent bits at the clip, with ``+samp_rate``
   * - ``top_prior_random_mi05``, ``top_prior_random_mi09``
     - 4x4 and 4x8 jobs at K=16 of every modulation, Gaussian priors at I_A
       0.5 and 0.9, LLR_SCALE from 16 in steps of 24, both bit orders, the
       second with gaps on ``s_prior``
   * - ``top_prior_zero``
     - Three prior jobs with every code zero, then the same channels and
       samples in jobs without priors. Both halves against the model, and
       the case writer prints how many LLRs and hard bits differ
   * - ``top_prior_zero_equal``
     - Four prior jobs with every code zero, each followed by the same
       channels and samples in a job without priors, at LLR_SCALE 16 and
       100. The expected beats and statistics of each prior job are those
       the model gives its twin without priors, so the test fails wherever
       the two differ. It is a known failure (known issues)
   * - ``top_prior_zero_entry``, ``top_prior_l8_zero_entry``
     - Prior jobs closed early on ``s_chan`` by the last-group flag, so that
       part of each job reads the zero entry, with random and strong codes of
       both signs on every RE (the 8-layer build adds jobs of 8 and 5 layers).
       Each job is run again with PRIOR_EN = 0 on the same channel, samples
       and early close. Every beat against the model, and the case writer
       fails unless the model gives every RE of an unwritten group the beat of
       its twin without priors, with LLRs of 0 or ``sg * LLR_CLIP``
   * - ``top_prior_q1024_zero_entry``
     - 1024-QAM build. Prior jobs closed early on ``s_chan`` with prior framing
       events among the unwritten groups: priors cut by an ``s_prior`` tlast
       on an RE of an unwritten group, a last RE of an unwritten group taken
       without a beat carrying tlast (``PRIOR_FRAME`` and the drop), and a job
       ended by a slot change on ``s_samp`` with its pad RE in an unwritten
       group. Each job again with PRIOR_EN = 0, as above
   * - ``top_prior_converged``
     - Design review finding 30. 4x8 16-QAM at K=16, 10 dB, LLR_SCALE 16,
       priors equal to the sent bits at the clip, then a mixed job at 12 dB
       with priors at the largest code. Every extrinsic sign and value
       against the model
   * - ``top_prior_converged_4x4``
     - Design review finding 30 as the review gave it. Two 4x4 16-QAM jobs at
       K=16, 10 dB, LLR_SCALE 16 and LLR_CLIP 127, with priors of 127 equal
       to the sent bits, one in each bit order. Every extrinsic sign and
       value against the model
   * - ``top_prior_opposite``
     - Priors opposite to the sent bits at the clip at 10 and 20 dB, then a
       2x2 job at LLR_SCALE 255 whose codes lie at the ends of the code range
       (127 and -128), which the input clip limits. The case passes a
       negative magnitude for that job, so its codes agree with the sent bits
   * - ``top_prior_zero_channel``
     - Design review finding 34. Zero channels and zero noise, four jobs of
       1, 2 and 4 layers with agreeing, Gaussian and random priors
   * - ``top_prior_noise_free``
     - Design review finding 34. Rayleigh channels with zero noise, priors
       Gaussian, agreeing and opposing at the clip
   * - ``top_prior_narrow``
     - Design review finding 33. 2x2 16-QAM at K=32 with the narrow flag,
       then three 2x2 jobs with Gaussian priors
   * - ``top_prior_mixed``, ``top_prior_k1``
     - Seven overlapping jobs of mixed modulations, layers and group sizes,
       each committed while the one before runs, one of them without
       priors, with six kinds of priors, at K=16 and at K=1
   * - ``top_prior_alternate``
     - Eight overlapping jobs that alternate PRIOR_EN, with ``m_out`` ready
       in 25% of cycles and ``+change_min=8``
   * - ``top_prior_slow_prior``, ``top_prior_slow_samp``
     - Three jobs of 24 to 96 REs, the second without priors, with
       ``s_prior`` one beat every 6 cycles and ``s_samp`` in every cycle, and
       the reverse
   * - ``top_prior_frame_tlast_early``, ``_no_tlast``, ``_old_slot``, ``_new_slot``
     - One case for each row of the prior framing table: ``tlast`` on the
       first, fourth and seventh beat of an 8-RE job, a job whose beats end
       without ``tlast`` (the drop ended by the next ``tlast`` and by a beat
       of the next slot), beats of slots 8 and 200 ahead of job 9, and a beat
       of slot 2 after three of slot 1. PRIOR_FRAME is read and cleared after
       each, and a clean prior job follows, checked bit for bit
   * - ``top_prior_frame_count``
     - A prior job that ends by its count with no ``tlast`` on either
       stream. PRIOR_FRAME is read and cleared, and then two more beats of
       the job's slot, the second with ``tlast``, come ahead of a clean
       prior job. They must be dropped without setting PRIOR_FRAME again,
       which the slot rule would set
   * - ``top_prior_frame_samp``, ``top_prior_frame_skip``
     - Prior jobs with an early ``tlast`` on ``s_samp``, a job ended by its
       count without ``tlast``, a slot change that closes a job with a pad
       RE, and samples of slot 2 that skip the bank of slot 1, whose
       ``s_prior`` beats are then dropped by the slot rule (design review
       finding 31)
   * - ``top_prior_reset``
     - Design review finding 31. A reset after 100 of the 336 ``s_prior``
       beats of a job. The source then sends the job's remaining beats, and
       two jobs of the same length follow, checked bit for bit
   * - ``top_prior_commit_scale``
     - Design review finding 32. Five jobs whose first ``s_chan`` beat is
       taken in the cycle after the commit that changes LLR_SCALE (16, 200,
       1, 255, 7)
   * - ``top_prior_commit``
     - BUILD1, CFG3 and IRQ_ENABLE reads, commits with PRIOR_EN and
       LLR_SCALE 0 alone and beside other reasons, each refused with
       COMMIT_ERR bit 10, and the jobs after them on the accepted set
   * - ``top_prior_apb_traffic``
     - Four overlapping jobs, one without priors, with the register checker
       and background accesses, and ENABLE cleared and set while samples and
       priors stream
   * - ``top_prior_apb_read_traffic``, ``top_prior_release_regs``
     - The ``apb_read_traffic`` and ``release_regs`` cases of the default
       build in the prior build
   * - ``top_prior_mixed_k32_same``, ``top_prior_back_to_back_same``
     - The ``mixed_k32`` and ``back_to_back`` cases, whose jobs have no
       priors, in the prior build. ``gen_case.py --same-as PRIOR_INPUT=0``
       stops unless the model of the build without the option gives the same
       stimulus and expected files
   * - ``top_prior_q1024_same``
     - The ``same_jobs_q1024`` case in the 1024-QAM prior build, checked in
       the same way against the 1024-QAM build without the option. Seven
       overlapping jobs without priors of 1 to 4 layers at K of 1, 4, 8, 16
       and 32 and two drawn at random, LLR_SCALE from 1 to 200 and both bit
       orders. Six of them have a 1024-QAM layer beside QPSK to 256-QAM
       layers
   * - ``top_prior_l8_same``
     - The ``same_jobs_l8`` case in the 8-layer prior build, checked against
       the 8-layer build without the option. Seven such jobs of 5 to 8
       layers of QPSK to 256-QAM
   * - ``top_prior_throughput``
     - 768 REs of 4x8 256-QAM at K=16 with Gaussian priors, both streams
       offered in every cycle, ``+measure +latency_limit=200
       +interval_limit=4``
   * - ``top_prior_throughput_paced``
     - The same job with a beat on each stream every 4 cycles and
       ``+stall_free``
   * - ``top_prior_latency_late_channel``
     - A 4-RE job followed by a prior job whose channel is still in the QR
       unit, ``+latency_limit=200``
   * - ``top_prior_phase_ahead3``
     - One prior job of 240 REs (4x8 256-QAM, K=16, 120 subcarriers x 2 symbols,
       group 12) with its bank READY, both streams on a schedule of one beat
       every 4 cycles with each RE's priors offered 3 cycles ahead of its sample,
       ``+stall_free +interval_limit=4 +latency_limit=200``
   * - ``top_prior_phase_ahead2``
     - The same with the priors 2 cycles ahead
   * - ``top_prior_phase_ahead1``
     - The same with the priors 1 cycle ahead
   * - ``top_prior_phase_even``
     - The same with the priors offered in the cycle of their sample
   * - ``top_prior_phase_behind1``
     - The same with the priors 1 cycle behind
   * - ``top_prior_phase_behind2``
     - The same with the priors 2 cycles behind
   * - ``top_prior_phase_behind3``
     - The same with the priors 3 cycles behind
   * - ``top_prior_phase_three_jobs_behind3``
     - Three such jobs back to back, the third one's channel sent while the first
       runs, with the priors 3 cycles behind
   * - ``top_prior_basic_one_lane``, ``_llr_w4``, ``_no_qam256``
     - ``prior_basic`` with ``NUM_LANES=1``, ``LLR_W=4`` and ``QAM256=0``
   * - ``top_prior_q1024_basic``, ``_random_mi05``, ``_random_mi09``, ``_mixed``
     - The cases of the same names with 1024-QAM as the largest modulation
   * - ``top_prior_l8_basic``, ``top_prior_l8_random``, ``top_prior_l8_mixed``
     - ``prior_basic`` in the 8-layer build, an 8x8 job of each modulation
       at K=16 with I_A 0.5 and 0.9, and five overlapping jobs of 8, 5, 3, 6
       and 1 layers, one without priors
   * - ``top_prior_l8_throughput_paced``
     - 768 REs of 8x8 256-QAM at K=16, a beat on each stream every 4
       cycles, ``+interval_limit=4 +stall_free +latency_limit=380``
   * - ``top_prior_l8_phase_ahead3``
     - One prior job of 240 REs of 8x8 256-QAM at K=16 with its bank READY, a
       beat on each stream every 4 cycles on a schedule with the priors 3 cycles
       ahead, ``+stall_free +interval_limit=4 +latency_limit=380``
   * - ``top_prior_l8_phase_behind3``
     - The same with the priors 3 cycles behind
   * - ``top_prior_l8_phase4_ahead3``
     - The 4x8 256-QAM job of ``top_prior_phase_ahead3`` in the 8-layer prior
       build, ``+latency_limit=380``
   * - ``top_prior_l8_phase4_behind3``
     - The same with the priors 3 cycles behind
   * - ``top_prior_l8_q1024_phase4_ahead3``
     - The 4x8 256-QAM job with the priors 3 cycles ahead in the 8-layer 1024-QAM
       prior build, ``+latency_limit=380``
   * - ``top_prior_l8_q1024_phase4_behind3``
     - The same with the priors 3 cycles behind
   * - ``top_prior_l8_q1024_random``
     - ``prior_l8_random`` in the 8-layer 1024-QAM build
   * - ``top_prior_refused``, ``top_prior_refused_q1024``
     - Default and 1024-QAM builds. BUILD1 bit 2 reads 0, IRQ_ENABLE bit 7
       reads back, commits with PRIOR_EN alone and beside LLR_SCALE 0, K 0
       and NOISE_EXP are refused with COMMIT_ERR bit 10, and two jobs run,
       with ``+prior_noise``

Tests outside the per-landing run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Seven top-level tests of the build are declared with ``.ci := no``. Each runs
a case whose feature another test of the per-landing run already covers in
another build or at other rates. ``make test-full`` and ``make
coverage-full`` run them.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Covered in the per-landing run by
   * - ``top_prior_gaps``
     - ``top_prior_slow_prior`` and ``top_prior_slow_samp``, the same case
       with each stream the slower one, where this test gives both streams
       random gaps
   * - ``top_prior_mixed_one_lane``
     - ``top_prior_mixed`` on two lanes and ``top_prior_basic_one_lane``
   * - ``top_prior_mixed_llr_w5``
     - ``top_prior_mixed`` and ``top_prior_basic_llr_w4``
   * - ``top_prior_mixed_no_qam256``
     - ``top_prior_mixed`` and ``top_prior_basic_no_qam256``
   * - ``top_prior_q1024_alternate``
     - ``top_prior_alternate`` in the prior build
   * - ``top_prior_q1024_frame_new_slot``
     - ``top_prior_frame_new_slot`` in the prior build
   * - ``top_prior_l8_q1024_mixed``
     - ``top_prior_l8_mixed`` and ``top_prior_l8_q1024_random``

Proof of the rank sort
~~~~~~~~~~~~~~~~~~~~~~

In the prior build the survivor sorter sorts the whole block of a level in
two stages by rank, in place of the Batcher merge of two sorted halves. The
sorter proof therefore has two tasks of that build, which drop the input
rule that each half is sorted. Ties of keys within one block may leave in any
order, and equal keys of earlier blocks still go first. The properties are
those of the ``sorter`` proof (KMAX 4, 4-bit key).

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Task
     - Make target
     - Result
   * - ``sorter.prove_prior``
     - ``make formal``
     - Proved for 2 children a parent, base case to depth 16 and induction,
       in about 5 CPU minutes
   * - ``sorter.prove_prior_c4``
     - ``make formal-slow``
     - Proved for 4 children a parent, base case to depth 16 in 97 minutes
       and induction in 6 minutes, on the current RTL with three solver
       jobs on a loaded machine

The rank sort is also proved alone at 8 entries, the block that the sorter
of 4 children a parent gives it (``ENTRIES`` 8, 4-bit key, 2 payload bits and
the side fields of ``sorter.prove_prior_c4``). The harness
``dv/formal/rank/anp_rank_sort_formal.sv`` holds the reset in the first cycle
and leaves the reset, the valid bit, the side fields and all 48 bits of the
block free in every later cycle. The synthesis front end of the proofs does not
read the implications of the rank sort's checker, so the harness states its
three properties again as one-expression assertions: each of the 8 positions
is taken by exactly one entry when the first stage is valid, output keys do
not decrease, and every value occurs as often at the output as in the block
that entered (with a free probe value, so that the proof covers every value).

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Task
     - Make target
     - Result
   * - ``rank.prove``
     - ``make formal``
     - Proved by k-induction at depth 4 (base case to the first sorted
       output at step 3, and the induction step), in 58 s on one core of a
       loaded machine
   * - ``rank.prove_each``
     - ``make formal-slow``
     - Proved. The permutation in the checker's own form, the count of each
       output entry in the input and the output, in 23 minutes on one core
   * - ``rank.cover``
     - ``make formal-cover``
     - A reversed block and a block with tied keys both reach a sorted output
       at step 3

Deliberate test bugs, each applied to a copy of ``anp_rank_sort.sv`` outside
the repository and run with ``rank.prove``: two outputs exchanged fail the
sorted-output property at step 3, ties compared with ``<=`` on both sides
fail the unique-rank property at step 2, and an output copied from its
neighbour fails the permutation property at step 3. ``rank.prove_each`` fails
on the first and third as well. A copy that sends ties to the higher
position passes, as it should, because the order within ties is free. The
side fields, which the checker does not cover, are not proved.

The proved properties run as concurrent SVA in the checkers of the survivor
sorter and of the rank sort in every sorter and lane test of the build.

Bound checkers
~~~~~~~~~~~~~~

The bound checkers state the properties below about the build. Those of a
build without ``PRIOR_INPUT`` show that no prior field, PRIOR_FRAME event or
``s_prior`` beat passes a unit there. The prior build also changes some
earlier assertions: the checks of a zero PED unit and of the noise scale's
rule apply to jobs without priors only, the sorted-block assertion of the
level element to blocks of vectors without priors on the element's axis,
and the survivor sorter's rule that each half of a block is sorted to builds
without the option. The LLR generator's checker takes a latency of 6 cycles
in the prior build, one more than in the default build.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Property
     - Statement
   * - ``a_prior_refused``, ``a_prior_refuses`` (register file)
     - After a refused commit, COMMIT_ERR bit 10 is set exactly when the
       shadow set had PRIOR_EN and the build lacks the option or LLR_SCALE
       is 0, and such a commit is refused
   * - ``a_prior_in_build``, ``a_prior_scale_range`` (register file)
     - Without the option the pending and active sets carry no prior field.
       A pending set with PRIOR_EN has rm in 128 to 256 and f in 1 to 8. The
       pending set's rm and f must also be those of its LLR_SCALE, checked by
       an exact integer inequality
   * - ``a_prior_frame_set``, ``a_prior_frame_quiet`` (register file)
     - A PRIOR_FRAME pulse sets IRQ_STATUS bit 7, and without the option the
       bit never sets
   * - ``a_ped_unit_range``, ``a_prior_fields_zero`` (QR unit)
     - Every entry has ``ped_down`` at most 16 and at most one of
       ``ped_unit`` and ``ped_down`` nonzero. An entry of a group without
       priors has no prior weight and no ``ped_down``
   * - ``a_prior_noise_floor``, ``a_prior_weight_range`` (QR unit)
     - A prior group with zero noise has the noise scale mantissa of RSQRT(1)
       (0xFFFE). A prior group whose PED unit is off both clamps has Wm in
       128 to 256
   * - ``a_handoff_before_next_end``, ``a_handoff_of_ended_group`` (QR unit)
     - The scaling hands each group to the first column step before the next
       group's last beat, and only a group that has ended, so that the terms
       held from a group's last beat are still its own at the hand-over
   * - ``a_entry_no_prior``, ``a_desc_no_prior`` (matrix store)
     - Without the option, entries read with no prior weight or ``ped_down``
       and descriptors hold no prior field
   * - ``a_prior_stage_enable``, ``a_prior_ready_needs_enable`` (rotation unit)
     - The ``s_prior`` stage is enabled exactly when the build has the option
       and the rotation unit is enabled, and ``s_prior_tready`` is low while
       it is not
   * - ``a_prior_beat_in_job``, ``a_prior_cut_takes_none``, ``a_pad_takes_no_prior`` (rotation unit)
     - A beat leaves the ``s_prior`` stage only while a prior job with uncut
       priors is open, never once the job's priors are cut and never with a
       pad RE
   * - ``a_prior_paired``, ``a_prior_take_with_re`` (rotation unit)
     - An RE of an uncut prior job is issued with a beat of its own slot
       number, and a beat is used only with an issued RE
   * - ``a_newer_waits``, ``a_older_dropped``, ``a_early_not_last``, ``a_unended_sets_drop`` (rotation unit)
     - A beat of a newer slot waits, a beat of an older slot is dropped
       without an issue, an early ``tlast`` comes on a used beat that is not
       the job's last RE, and a last RE without ``tlast`` starts the drop
   * - ``a_prior_events_onehot``, ``a_prior_err_pulse`` (rotation unit)
     - At most one framing event a cycle, each giving one PRIOR_FRAME pulse
       in the next cycle
   * - ``a_prior_hold``, ``a_prior_known``, ``a_prior_controls_known`` (rotation unit)
     - Priors and codes hold while the dispatcher refuses a vector, and they
       and the stream controls are never unknown
   * - ``a_prior_zero_without_job``, ``a_prior_unused_layer_zero``, ``a_ped_down_prior_only`` (rotation unit)
     - A vector of a job without priors or of a pad RE has zero priors and
       codes, layers past the job's have zero priors, and only a prior job
       has ``ped_down``
   * - ``a_pen_range``, ``a_ped_down_range``, ``a_code_clipped``, ``a_code_past_build_zero`` (rotation unit)
     - Every penalty is at most 16,252, ``ped_down`` at most 16, every code
       within the job's LLR_CLIP, and codes past the build's slots zero
   * - ``a_prior_queue_with_vec``, ``a_prior_tied_off``, ``a_prior_vec_tied_off`` (rotation unit)
     - The queues of the codes and of the mapped priors each hold an entry
       whenever the unit hands a vector to the dispatcher. Without the option, the stage, its framing state
       and every vector's prior fields stay zero
   * - ``a_prior_pass`` (dispatcher)
     - A lane takes the priors that the rotation unit offered with its vector
   * - ``a_code_no_overflow``, ``a_code_no_underflow``, ``a_code_order`` (dispatcher)
     - Each lane's prior FIFO never holds more entries than the lane has
       result credits, is never read empty, and returns the codes of the lane's vectors in
       dispatch order in the slots the build keeps
   * - ``a_prior_zero`` (dispatcher)
     - Without the option the lanes and LLR generators receive no priors or
       codes
   * - ``a_code_pop_result``, ``a_result_after_pop``, ``a_no_code_pop`` (LLR generator)
     - Every prior FIFO read is followed 2 cycles later by a result, and
       every result by a read 2 cycles before it. Without the option there
       is no read
   * - ``a_prior_job``, ``a_ped_down_range``, ``a_prior_placed`` (search lane)
     - Only a prior job of the prior build carries ``ped_down`` (at most 16),
       and priors only in the label bits of its own layers and modulations
   * - ``a_prior_tied_off``, ``a_job_without_priors`` (level element)
     - Without the option, and in a job without priors, a level gets no
       priors and no ``ped_down``
   * - ``a_ped_down_range``, ``a_prior_bit`` (level element)
     - ``ped_down`` at most 16 and not beside a ``ped_unit``, every penalty at
       most 16,252, and no prior on a label bit beyond the layer's
       constellation
   * - ``a_narrow_kept``, ``a_valid_first`` (level element)
     - At level 2 of a narrow prior job each parent keeps at most 2 valid
       children, and elsewhere the valid children of a parent come before
       its invalid ones
   * - ``a_rank_unique``, ``a_output_sorted``, ``a_output_permutation`` (rank sort)
     - Each output position is taken by exactly one entry, the output block
       is sorted by key, and it holds every input entry as often as the input

Cover points of the new checkers record prior commits, a refused LLR_SCALE of
0, PRIOR_FRAME events, prior groups with a downward and an upward PED unit, a
full prior FIFO and a FIFO read beside a write.

Per-landing run
~~~~~~~~~~~~~~~

The per-landing run covers the build as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - For the a-priori input build
   * - ``lint``
     - Verilator and slang lint ``PRIOR_INPUT=1`` alone, with ``QAM1024=1``
       and with ``LAYERS_MAX=8``. ``lint-unread`` checks ``PRIOR_INPUT=1``
       at the default size (build ``prior`` of its list), in about 105 s of
       processor time, but not the prior builds with 1024-QAM or 8 layers.
       In the builds without the option its list names the ``s_prior`` and
       prior inputs that they never read. In build ``prior`` it names the
       bits that the default build leaves unread for 1024-QAM and the
       8-layer option, and beside them the prior codes of slots 32 to 79,
       the priors of the fifth label bit of each axis and of layers 4 to 7,
       and in each level element the priors of the axis that the level does
       not detect
   * - ``elab``
     - The synthesis front end reads the same three builds, and
       ``elab-refuse`` requires ``PRIOR_INPUT=1 SOFT_OUTPUT=0`` to stop with
       the message ``PRIOR_INPUT needs SOFT_OUTPUT``
   * - ``formal``
     - ``sorter.prove_prior`` and ``rank.prove``. ``sorter.prove_prior_c4``
       and ``rank.prove_each`` run in ``make formal-slow`` only
   * - ``coverage``
     - The tests of the build are not counted (``PRIOR_INPUT=0`` is one of
       the ``BUILD_DEFAULTS``), except those that set no build option:
       ``regs_prior``, the rank sort tests and ``top_prior_refused``. ``make
       coverage-full`` runs every test of the build in Verilator in its own
       parameter set
   * - ``test``
     - Every test of the build, ``model_prior`` among them, but the seven
       declared with ``.ci := no``. ``make accuracy-prior`` does not run

Mutants
-------

Each row of ``dv/mutants/mutants.tsv`` changes one line of the RTL with an
operator from the fixed list of ``dv/mutants/mutants.py`` and names the tests
that must catch it, which the script takes from the unit's line in
``dv/mutants/units.tsv``. The line of every unit that the 1024-QAM build
changes also lists the unit's tests of that build, because a mutant on a line
that only the 1024-QAM build elaborates can be caught only there.
The QR unit's line does not list ``qr_q1024_zero``, which failed until a weak
matrix took exponent 13, or the weak-matrix tests, which came later.
The line of every unit that the a-priori input option changes lists the
unit's tests of that option first (Rows of the a-priori input RTL below).
Each row keeps the test list of its draw.

Rows m34 to m56 were drawn on the lines added since the release commit
(b2eab92), one draw per unit with the script's default seed, for example
``python3 dv/mutants/mutants.py draw --since b2eab92 --unit qr --count 4``. A
single draw of 20 rows would have put 11 of them in the level element and
none in the rotation unit, the matrix store, the search lane or the output
packer. Each draw takes half its count from control lines, and only the QR
unit, the level element, the search lane and the LLR generator have changed
control lines, so 10 of the 23 rows are control rows. The dispatcher has no
row, because none of its changed lines holds an operator of the list.

.. list-table::
   :header-rows: 1
   :widths: 16 10 22 52

   * - Unit
     - Count
     - Rows
     - Result
   * - ``regs``
     - 4
     - m34, m35
     - Killed
   * - ``qr``
     - 4
     - m36 to m39
     - m37 proved equivalent, the others killed
   * - ``rotate``
     - 4
     - m40, m41
     - Killed
   * - ``matrix_store``
     - 2
     - m42
     - Killed
   * - ``level_pe``
     - 7
     - m43 to m49
     - m43, m44 and m45 proved equivalent, the others killed
   * - ``search_lane``
     - 2
     - m50
     - Proved equivalent
   * - ``llr_gen``
     - 5
     - m51 to m55
     - m54 and m55 proved equivalent, the others killed
   * - ``out_pack``
     - 2
     - m56
     - Does not build

``python3 dv/mutants/mutants.py run --id m34 ... m56`` killed 15 of the 23
rows. In the 1024-QAM build ``OUT_BITS`` equals ``NUM_BITS_MAX``, so the
``<=`` of m56 opens the narrow branch of the output packer, whose part-select
then runs against its range. The row is marked gone, as the table does for a
row that does not build. The seven survivors were examined, and each was
found to change the unit only under inputs that the design never gives it or
in bits that nothing reads, so no test was changed. All seven are proved.
``python3 dv/mutants/mutants.py equiv m37 m43 m44 m45 m54 m55`` passed in 12
minutes on two cores, and ``python3 dv/mutants/mutants.py equiv m50`` in 4
minutes on a shared machine, whose 15 tasks ran side by side in 1.7 GB
together.

m55 casts ``-magnitude`` wider before it is assigned to the narrower
``folded``, and eqy proves it directly. m54 compares the folded 1024-QAM
magnitude with ``>= 8`` instead of ``> 8``. The fold of an odd magnitude is
odd, so the two agree on every legal symbol, and eqy proves it with the
symbol inputs held on the odd-integer grid, as for m18. Its 12,376
partitions took 10 minutes on two cores shared with the other proofs.

m43, m44 and m45 load the scaled bias and the PED unit of the level element
also on non-first beats and on an idle stage that holds a first flag, the same
kind of change as m05. Each is proved on level 2, which has the cancellation
stages, and on level 3, with the lane framing of m05, and in the 8-layer
1024-QAM build also on levels 8 and 9, whose real element has four
cancellation stages. The miter of m44 and m45 compares the original and the
mutant, and PDR proves in under a minute a level that the flags of the
multiply, grid and select stages agree and that every read of ``mul_unit``,
``grid_unit`` and ``select_unit`` sees equal values in both. The same miter
for the select bias of m43 takes the multipliers of the grid stage into the
proof, and PDR had not closed it after 35 minutes. m43 is therefore proved on
the mutant alone. Once a first beat has loaded the select bias, the grid stage
still holds the bias and PED unit of that load whenever the mutant loads
again, so the extra loads write the value already held, and every valid beat
of the grid stage comes after such a load. PDR proves this for each level.
Cover runs outside the table reached the reads of the miters of m37 and m44
and the extra loads of m43.

m37 sets the square-root flag of the QR scaling stage out of reset, which
writes the noise products, rows and powers once in the first three cycles
after reset and no other state. Its miter feeds the 32 beats of each group in
order (64 in the 8-layer build), as the channel ingest does. PDR proves in
under a minute that the noise flags agree from the third cycle on and that
every read of ``noise_row_q`` and ``noise_power_q`` follows a later write of
the noise pipeline, which writes every layer again from operands that are
equal in both.

m50 fills the bits of a level's record below its offset with ones instead of
zeros. These bits hold the rows and cores of earlier layers, and of them a
level reads only ``z`` and ``r_off`` of its own layer at an imaginary level,
whose element does not use them. The proof has two parts, and each is run in
the default, the no-256-QAM and the 1024-QAM build and in the 8-layer form of
each.

The first part is a miter of the original and the mutated lane at KMAX 32 in
which the context FIFOs, the level elements and the sorters of both lanes are
cut. Each cut block is the same RTL in both lanes and starts from the same
state, so the miter assumes that their outputs agree and asserts that their
inputs and the lane's ports agree, with ``z`` and ``r_off`` left out at the
imaginary levels. The flattened lane has no combinational loop (a check of
the default lane at KMAX 4 found none), so this carries over to the whole lane
by induction over the cycles. KMAX sizes only the cut sorters, so the part
holds for every KMAX. When the whole context of the imaginary levels is
asserted instead, the miter of the default build fails, which shows that it
sees the filled bits.

The second part is a miter of two elements at each imaginary level (1, 3, 5
and 7, and 9 to 15 in the 8-layer builds) whose inputs differ only in ``z``
and every entry of ``r_off``. Nothing in the element reads those fields at
these levels, so the optimization before the proof merges the two copies and
PDR closes at once. At level 6 the same script leaves both copies (3,145 cells
against 37 at level 7, 1024-QAM build).

The registers that the two parts model, those of the lane itself and of the
imaginary elements, start from zero in both copies, because the merge and the
signal correspondence that close the proofs need a common start value. A
common start state other than zero is therefore covered only for the cut
FIFOs, sorters and real elements. The proofs are unbounded (PDR after signal
correspondence in ABC).

``make mutants`` ran the 41 rows with status ``ci`` before the draw of m57 to
m70 (49 rows since, all killed in both timed runs of ``.ci/run``). Run one row
at a time on one core, those 41 took 13 minutes, 6 for the 26 release rows and 7 for the 15
rows of the 1024-QAM build. The regs rows take longest among the new rows
(about 40 s), because the script builds all 21 tests of the unit before the
first one runs. Spread over the 8 workers of an 8-core run, these row times
give about 100 s. The 8-core run itself was not measured.

The 8-layer option moved most of the mutated lines. A row whose line only
moved keeps its fault at the new line number, and a row whose text now occurs
more than once in its file (m09, m23, m36) names the line of the same
register as before. Where the line itself was rewritten, the same kind of
fault is planted on the line that now does the same job, in the same unit:

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Row
     - Line before
     - Line now
   * - m17
     - The row 1 arm of the rotation unit's own ``offdiag_index()``, ``==``
       to ``!=``
     - The off-diagonal pair index is now the package function, so the fault
       is on the layer-count match of the reorder loop, ``==`` to ``!=``
   * - m24
     - The layer guard of the QR noise product, ``<`` to ``<=``
     - The same guard on ``COUNT_W'(layer)``
   * - m26
     - ``step = layers - 1 - index``, ``-`` to ``+``
     - ``step = layers - (index + 1)``, with ``index - 1``, the same
       offset of two steps
   * - m29
     - ``col = layers - 1 - other``, ``-`` to ``+``
     - ``count-1-other`` to ``count+1-other`` in the call of
       ``offdiag_index()``
   * - m38
     - The sum of ``ns_exp``, ``+`` to ``-``
     - The same sum, now ``ns_exp_fine``, before the 8-layer correction
   * - m40
     - The two-layer test of ``narrow``, ``==`` to ``!=``
     - The same test on ``LAYERS_WIDTH``

Every unit's line in ``dv/mutants/units.tsv`` also lists the unit's tests of
the 8-layer build, and the ``ci`` rows carry them too. ``python3
dv/mutants/mutants.py run --jobs 3`` killed all 41 ``ci`` rows in about 9
minutes on the loaded build machine. Each row is killed by the first failing
test, which is a default-build test for every row, so the rows were also run
against their 8-layer tests alone, with the script's own apply and run steps
on one worker (about 12 minutes). All 39 rows that name 8-layer tests were
killed by one of them. The two rows of the skid buffer (m02, m07) name none,
because the buffer does not change with the option. The 106 tests that the
rows name pass on the unmutated tree.

The rows marked equivalent follow their lines in the same way.
m16 is now on the pair stage of ``power_pair_q``, which takes every pair of
layers, and m50 on ``level_record``, which lost its cast to ``record_t``. The
line of every such row still holds the row's text at the row's line number.

Equivalent rows on the present RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each row marked equivalent is proved again on the present RTL in the default,
1024-QAM, ``LAYERS_MAX=8`` and 8-layer 1024-QAM builds, where the build
elaborates its line, and m50 also in the three builds without 256-QAM, as
before. A SymbiYosys proof has one task for each build and level, and an eqy
proof has one file for each build (``m16.eqy``, ``m16_l8.eqy``,
``m16_q1024.eqy`` and ``m16_l8_q1024.eqy``). ``make mutants-equiv`` runs the
files of a row side by side. The times below are wall-clock times of one run
on the shared build machine at a load average of 40 to 80, much of it from
these proofs themselves. The three default tasks of m05, which took about a
minute and a half before, took 7 minutes in this run.

.. list-table::
   :header-rows: 1
   :widths: 10 26 44 20

   * - Row
     - Mutated line
     - Builds and levels proved
     - Time
   * - m05
     - Every build
     - Default and 1024-QAM at levels 2, 4 and 6, ``LAYERS_MAX=8`` and
       8-layer 1024-QAM at levels 2 to 14
     - 56 minutes
   * - m12
     - Every build with soft output
     - Default, 1024-QAM, ``LAYERS_MAX=8``, 8-layer 1024-QAM
     - 56 minutes
   * - m16
     - Every build
     - Default, 1024-QAM, ``LAYERS_MAX=8``, 8-layer 1024-QAM
     - 44 minutes
   * - m18
     - Every build with 256-QAM
     - Default, 1024-QAM, ``LAYERS_MAX=8``, 8-layer 1024-QAM
     - 55 minutes, 8.5 minutes in a second run
   * - m37
     - 1024-QAM builds
     - 1024-QAM, 8-layer 1024-QAM
     - 1 minute
   * - m43
     - 1024-QAM builds
     - 1024-QAM at levels 2 and 3, 8-layer 1024-QAM at levels 2, 3, 8 and 9
     - 16 minutes
   * - m44, m45
     - 1024-QAM builds
     - 1024-QAM at levels 2 and 3, 8-layer 1024-QAM at levels 2, 3, 8 and 9
     - under a minute each
   * - m50
     - Every build
     - Default, no-256-QAM, 1024-QAM and the 8-layer form of each, the
       lane miter and the imaginary levels
     - 101 minutes
   * - m54, m55
     - 1024-QAM builds
     - 1024-QAM, 8-layer 1024-QAM
     - 40 minutes, side by side

Every row above was proved by ``python3 dv/mutants/mutants.py equiv``. The
first runner of m18 was stopped before its four eqy runs ended, to start m54
and m55 beside them, and those runs passed. A second run of the runner then
proved m18 in 8.5 minutes at a load average of 5 to 15, which shows how much
of the times above is the load. The builds with 4-bit LLRs or hard output only, and those without
256-QAM for rows other than m50, were not run. They hold the mutated lines at other widths,
apart from m12's soft stage, which the hard-output build does not have.

Besides the build parameters, five harnesses were changed. The eqy files of
m16 take the undefined value that a function call leaves on the input of each
noise product multiplier, while the enable of its register is low, as the
other input of that multiplexer on both sides, as synthesis does. The two
multipliers then merge, and PDR closes each noise product partition in under
a minute, where the earlier proof gave them to a SAT pass without a time
limit. The miter of m37 named the QR types ``row_t`` and ``qr_ctx_t``, which
the 8-layer option removed, and counted 32 beats a group. It now declares the
outputs at the widths of the build and counts the 32 or 64 beats of a group.
The rows out of the 8-layer build read ``noise_hold_q``, a copy of the noise
rows taken with the last beat of a group, so in that build the miter asserts
that every read of a noise row follows a copy taken after the cycles in which
the mutant writes. The second miter of m50 drove three ``r_off`` entries of the
other element, as many as the context held before the 8-layer option, and the
other four entries were zero in that copy. It now drives all seven. m12 was
proved on the soft stage at its module defaults, which no build uses. It is
now read through the LLR generator of the build, whose instance sets the label
count and side-band width. m18 and m54 share one odd-grid wrapper, which sets
the low bit of the symbols of all eight layers.

Rows of the 1024-QAM and 8-layer RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows m57 to m70 were drawn in one draw over every unit, on the lines that the
1024-QAM and 8-layer options added to the release RTL, with a seed that no
earlier draw used (the earlier draws used the script's default, 2026)::

   python3 dv/mutants/mutants.py draw --since 6187cc0 --count 14 --seed 2027

Seven rows are control rows and seven are datapath rows. The rows were
committed to the table before the first run. The draw is random over the
added lines, so some of the added logic has no row, among it the cancellation
tree of layers 4 to 7, the 64-beat framing of the channel ingest and the
lane-order queue of the dispatcher.

.. list-table::
   :header-rows: 1
   :widths: 10 14 40 36

   * - Row
     - Unit
     - Mutated logic
     - Result
   * - m57
     - ``qr``
     - Build check of ``LAYERS_MAX`` in the QR scaling stage
     - Does not build, marked gone
   * - m58, m59
     - ``level_pe``
     - Loads of the PED coarsening flag of a job of 5 to 8 layers, in the
       select and the multiply stage
     - Proved equivalent
   * - m60
     - ``out_pack``
     - Clipped flag of the output beat, from the 7-bit clip count
     - Killed by ``back_out_pack``
   * - m61
     - ``search_lane``
     - PED coarsening flag of a level's context
     - Killed by ``search_lane_l8_s71``
   * - m62
     - ``level_pe``
     - Load of the grid bias in the multiply stage
     - Proved equivalent
   * - m63
     - ``rotate``
     - Slots of the rotated observation past the job's layers
     - Proved equivalent
   * - m64
     - ``qr``
     - Pivot choice of the pair stage of the pivot tree
     - Killed by ``qr_random``
   * - m65
     - ``qr``
     - Noise exponent of a build without 1024-QAM
     - Killed by ``qr_random``
   * - m66
     - ``level_pe``
     - Shift of the odd grid thresholds
     - Killed by ``search_pe_l0``
   * - m67
     - ``regs``
     - Shadow load enable, CFG4 included
     - Killed by ``regs_random``
   * - m68
     - ``qr``
     - Clamp of the PED unit at zero
     - Proved equivalent
   * - m69
     - ``level_pe``
     - Sum of the squared-error parts
     - Killed by ``search_pe_l0``
   * - m70
     - ``qr``
     - Keep flags of the first product pass of the column step
     - Killed by ``qr_random``

``python3 dv/mutants/mutants.py run --id m57 ... m70`` killed 8 of the 14
rows. m57 inverts the build check of the QR scaling stage, so every build
stops at elaboration with the ``LAYERS_MAX`` error, and the row is marked gone
as the table does for a row that does not build. The five survivors were
examined, and each was found to change no value that the unit reads or passes
on, so no test was added. Each is proved with ``make mutants-equiv``:

.. list-table::
   :header-rows: 1
   :widths: 10 64 26

   * - Row
     - Proof
     - Builds
   * - m58, m59
     - A miter of the original and the mutated level element with the lane
       framing of m05. PDR proves that the stage flags agree and that every
       read of ``grid_coarse``, ``select_coarse`` and ``square_coarse`` sees
       equal values
     - 8-layer at levels 0, 2, 3 and 14, 8-layer 1024-QAM at level 14
   * - m62
     - A check of the mutated element alone. The grid bias is read only on a
       first beat of the grid stage, and PDR proves that such a beat was a
       first beat of the multiply stage in the cycle before, where it made the
       load of the original from the same operands
     - default at levels 2 and 3, 1024-QAM at level 2, 8-layer at levels 0
       and 14, 8-layer 1024-QAM at level 14
   * - m63
     - Two parts, by k-induction. The multiplier alone turns a second phase
       whose last row of Q is zero into a zero last row six cycles later. The
       rotation unit with the multiplier cut, and that behaviour assumed,
       keeps each result beside the context pushed with its issue, so that
       every result popped for a job of fewer layers than the build has a
       zero last row, which is what the mutant copies into the slot past the
       job's layers
     - default, 8-layer 1024-QAM
   * - m68
     - A check of the mutated scaling stage alone. PDR proves that in every
       state its PED unit equals the clamp of the original applied to the
       same trial value, which is the only signal of the changed block
     - 1024-QAM, 8-layer 1024-QAM

m58 and m59 load the coarsening flag of the square and grid stages also on
the other beats and on an idle stage that holds a first flag, the same kind of
change as m44 and m45. Level 14 has the longer cancellation of layers 4 to 7,
with its axis stage one cycle later. m62 is the same kind of change on the
grid bias. A miter of the grid biases themselves, as first tried for m43, had
no answer after a minute and a half and was stopped. m68 clamps a trial of
zero through the first arm instead of the third, which also gives zero. eqy
on the whole scaling stage was stopped after 10 minutes with about 600 of its
3,078 partitions proved, because the partitions of the noise products take
minutes each, as they do for m16.

m63 fills ``z[layers]`` of the rotation unit's output, which the original
leaves at zero, from the last row of the popped result. The rotation unit
zeroes the rows of Q past the job's layers before the multiplier, and the
multiplier's rounding with a shift of at least one turns a zero sum into
zero, so the slot stays zero. The induction of the unit part carries the
order of the two queues: equal read pointers, a context count equal to the
result count plus the second phases in flight, and the context index of each
second phase. PDR had no answer on the whole unit with the multiplier left in
(frame 13 after 12 minutes) or on the cut unit without these invariants (14
minutes).

Each proof was checked against a fault it must find. A copy of the level
element whose square stage took the grid stage's flag fails the miter of m58,
a clamp with its bound moved to one fails the check of m68, the multiplier
part of m63 fails when it takes the first row of Q for the last, and the unit
part of m63 fails when it asserts a zero in the last slot of the job's own
layers. ``python3 dv/mutants/mutants.py equiv m58 m59 m62 m63 m68`` proves the
five rows in 74 s on two workers of the shared machine.

``make mutants`` runs the 8 new ``ci`` rows, 49 rows in all. Run on four
workers of the shared machine, the 8 rows took 159 s of user and 38 s of
system CPU time (7 minutes of wall-clock time). Each row stops at its first
failing test, which is a default-build test for every row but m61. Spread over
8 workers, this CPU time comes to about 25 s of the mutants step, and to under
2 minutes on two cores, an estimate that was not measured in a CI run.

Rows of the a-priori input RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows m71 to m78 were drawn in one draw over every unit, on the lines that the
a-priori input option added or changed since commit 321d6be, with a seed that
no earlier draw used::

   python3 dv/mutants/mutants.py draw --since 321d6be --count 8 --seed 2028

The script now writes each draw's options as a comment line above the header
of ``dv/mutants/mutants.tsv``, and the line of the draw of m57 to m70 was added
there by hand. Two changes to the draw came before it. The prior map
(``anp_prior_map.sv``), which the option adds inside the rotation unit, became
a unit of ``dv/mutants/units.tsv`` with the rotation unit's prior-build tests,
and a generate condition whose block only stops elaboration is no longer a
candidate, because it holds no logic and its fault stops every build, as m57
did. Of the changed lines, 104 control and 114 datapath lines hold an
operator of the list, and anp_top.sv and the package stay outside the draw as
before. The rows were committed to the table before the first run.

The unit lines of ``units.tsv`` list the unit's tests of the option before
their other tests. These are the tests declared with ``PRIOR_INPUT=1``, the
rank sort tests for the sorter and, for the register file, also the
``regs_prior`` tests of the builds without the option. The rows of the option
name both lists, because the draw takes changed lines, and the option moved
some lines of the plain build into ``if (!PRIOR_INPUT)`` blocks, which only
the tests without the option elaborate. Five of the eight rows fell on such
lines (m72, m74, m75, m76 and m78).

.. list-table::
   :header-rows: 1
   :widths: 10 14 40 36

   * - Row
     - Unit
     - Mutated logic
     - Result
   * - m71
     - ``llr_gen``
     - Reset of the valid flag of the extrinsic stage
     - Killed by ``back_llr_gen_prior``
   * - m72
     - ``level_pe``
     - Invalid flag of a child on a used layer, build without the option
     - Killed by ``search_pe_l0``
   * - m73
     - ``qr``
     - Up-shift field of the PED unit of a prior job
     - Proved equivalent
   * - m74
     - ``llr_gen``
     - Prior flag of the soft path, build without the option
     - Proved equivalent
   * - m75
     - ``level_pe``
     - Sign of the low part in the cross product of the squared error, build
       without the option
     - Killed by ``search_pe_l0``
   * - m76
     - ``matrix_store``
     - Prior flag of the bank descriptor that the store passes on, build
       without the option
     - Killed by ``front_store``
   * - m77
     - ``prior_map``
     - Layer select of the codes of a detection index
     - Killed by ``front_rotate_prior``
   * - m78
     - ``level_pe``
     - Unused-layer branch of the child, build without the option
     - Killed by ``search_pe_l0``

``python3 dv/mutants/mutants.py run --id m71 m72 m75 m76 m77 m78 --jobs 2``
killed the 6 ``ci`` rows on two cores of the shared machine. The two
survivors change no value that the unit passes on, so no test was added.

m73 splits the PED unit into its up and down shifts with ``unit <= 0`` in
place of ``unit < 0``. A unit of zero then takes the first arm, which also
gives an up-shift of zero. ``dv/mutants/equiv/m73`` checks the mutated QR unit
alone with SymbiYosys. Its up-shift field must equal the original's split of
the same unit register, with the scaling stage, the column steps and the field
queue left as black boxes, so the register takes every value. PDR proves it in
the four builds with the option (alone, with 1024-QAM, 8-layer and 8-layer
1024-QAM) in 4 s. The same check fails in all four builds on a copy whose
split compares with ``<= 1``.

m74 sets the prior flag of the soft path to one in a build without the option.
There the flag is read only by the reduction that marks it unused, so nothing
that the LLR generator registers or sends reads it. eqy proves the mutated
generator equal to the original in the default, 1024-QAM, 8-layer and 8-layer
1024-QAM builds, with the flag itself left unmatched
(``dv/mutants/equiv/m74``). ``python3 dv/mutants/mutants.py equiv m74`` proved
the four builds in 2,743 s on one core of the shared machine. On a copy of the mutant
whose soft path also inverts the side band that it passes to the soft stage,
the default-build check found 64 partitions of that side band not equivalent
within its first 1,146, and the run was stopped there.

Twelve earlier rows marked equivalent were proved again on the RTL of the
option. ``python3 dv/mutants/mutants.py equiv m37 m43 m44 m45 m58 m59 m62 m63
m68`` took 294 s on two workers, and ``python3 dv/mutants/mutants.py equiv
m18 m54 m55`` took 31 minutes on three workers of the shared machine. m05,
m12, m16 and m50, whose proofs take from three quarters of an hour to almost
two hours, were not run again.

``make mutants`` runs the 6 new ``ci`` rows, 55 rows in all, and killed all 55
on this RTL. Seven earlier rows (m01, m34, m35, m42, m50, m61 and m67) keep
their text at a new line number after the register file and the search lane
of the option. Run on six workers of the shared machine, the target took 29
minutes of wall-clock time and 1,007 s of user and 295 s of system CPU time.
The three level element rows on lines of the build without the option (m72,
m75 and m78) run the unit's 25 tests of the option before the default-build
test that kills them.

Equivalent rows in the a-priori input build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Ten rows marked equivalent mutate lines of the LLR generator (four rows) and
the level element (six rows) that the build with ``PRIOR_INPUT=1`` also
elaborates. Its LLR generator carries 12-bit values through the soft stage and adds the extrinsic
stage, and its level element holds the PED unit registers in every build and
has another square and sum stage. Each of these rows is proved in the prior
builds that hold its line, with its own harness, which now takes the option as
a parameter. The eqy files of these builds are named ``<id>_prior*.eqy`` and
the SymbiYosys tasks ``level<n>_prior*``, so ``python3 dv/mutants/mutants.py
equiv --build prior`` runs them alone. ``--build`` takes a pattern that the
build name of an eqy file or sby task must match, and ``--timeout`` gives each
run a wall-clock budget, after which the run is stopped and the row is
reported undecided, which fails the command.

.. list-table::
   :header-rows: 1
   :widths: 10 44 26 20

   * - Row
     - Builds and levels proved
     - Proof
     - Time
   * - m12
     - prior, prior 1024-QAM, prior 8-layer, prior 8-layer 1024-QAM
     - eqy on the soft stage, 563, 687, 1,068 and 1,316 partitions
     - 38, 45, 14 and 16 minutes
   * - m18
     - prior, prior 1024-QAM, prior 8-layer, prior 8-layer 1024-QAM
     - eqy on the odd symbol grid, 4,130, 5,121, 7,136 and 8,383 partitions
     - 35, 49, 43 and 49 minutes
   * - m54
     - prior 1024-QAM, prior 8-layer 1024-QAM
     - eqy on the odd symbol grid, 5,121 and 8,383 partitions
     - 49 and 58 minutes
   * - m55
     - prior 1024-QAM, prior 8-layer 1024-QAM
     - eqy, 3,473 and 6,415 partitions
     - 40 and 61 minutes
   * - m05
     - prior and prior 1024-QAM at levels 2, 4 and 6, prior 8-layer and
       prior 8-layer 1024-QAM at levels 2 to 14
     - miter of the stage parameters
     - 50 minutes
   * - m44, m45
     - prior and prior 1024-QAM at levels 2 and 3, prior 8-layer and prior
       8-layer 1024-QAM at levels 2, 3, 8 and 9
     - miter of the PED unit registers
     - 4 minutes
   * - m58, m59
     - prior 8-layer at levels 0, 2, 3 and 14, prior 8-layer 1024-QAM at
       level 14
     - miter of the coarsening flags
     - 2 minutes
   * - m62
     - prior at levels 2 and 3, prior 1024-QAM at level 2, prior 8-layer at
       levels 0 and 14, prior 8-layer 1024-QAM at level 14
     - check of the grid bias reads
     - 1 minute

The times are wall-clock times of each eqy run, in the order of the builds,
and of each SymbiYosys run. The runs shared one or two cores of the build
machine with each other and with other jobs. The six eqy runs in the prior and
prior 1024-QAM builds ran together on one core, the 8-layer runs together on
one or two, and the SymbiYosys tasks of a row ran one after another. A first
8-layer run of m12, which shared one core with five others, was stopped with
160 of 1,068 and 84 of 1,316 partitions proved, and the times above are those
of a second run on two cores. Every proof ran on the RTL of commit 79efcc2.
The level element rows (m05, m44, m45, m58, m59 and m62) were proved again
in the same prior builds and levels on commit 0877602, whose element adds
the prior PED sum in two halves, with ``python3 dv/mutants/mutants.py equiv
--build prior`` on six cores beside the two-core timed run of ``.ci/run``: m05 in 162 s and
the others in 4 to 18 s each. The LLR generator changed after 79efcc2 only in
formatting, and its rows were not proved again.

m44 and m45 were proved before in the 1024-QAM builds only, the builds that
had the PED unit registers. The prior build holds them without 1024-QAM
too, and it reads ``select_unit`` in the placement shift of the select stage
and in ``square_unit``, both on a valid select beat, and ``grid_unit`` only in
the load of ``select_unit``. These reads lie inside those that the miter
asserts, whose 1024-QAM setting is now a parameter. In the prior build
``select_coarse`` is read on every valid select beat and ``square_coarse`` on
a first beat of the square stage, inside the reads that the miter of m58 and
m59 asserts. The prior build loads the select bias from the grid bias on a
first beat of the grid stage, as the other builds without 1024-QAM do, which
is the read that the check of m62 covers. A copy of the element whose grid
stage loads ``select_unit`` from ``mul_unit`` fails the miter of m45 at level
2 of the prior build and level 8 of the prior 8-layer build.

The odd-grid wrapper of m18 and m54 now passes the option and the prior code
ports of the generator, which a build without the option does not read. With
the new wrapper, ``m18.eqy`` (default build) and ``m54.eqy`` (1024-QAM build)
passed again in 5 minutes each on two cores. The other files of m18 and m54
without the option were not run again. The default-build tasks of m44, m58
and m62, whose miters now take the option as a parameter, passed again in
under half a minute each.

The other rows marked equivalent were not run in the prior build. The lines
of m43 (the scaled select bias) and m74 (the prior flag of the soft path) lie
in blocks that the prior build does not elaborate. m16, m37 and m68 mutate the
QR scaling stage, which has no parameter of the option and is instantiated
with the same parameters in the prior build, so the module that their proofs
read is the one that the prior build elaborates. m73 was proved in the prior
builds when it was drawn. m50 mutates the level records of the search lane
and m63 the output slots of the rotation unit. Both lines run in the prior
build, which keeps the prior fields in the level records and adds the prior
map to the rotation unit, so both harnesses take the option. m63 is proved
in the four prior builds (tasks ``mult_prior*`` and ``unit_prior*``, the
rotation unit with its multiplier and prior map cut, under a minute each),
and a copy that lets the last row of Q through for a 3-layer job fails the
unit task. m50 is proved in the prior build by the lane miter (3 minutes 40 s)
and the imaginary elements of levels 1, 3, 5 and 7 (42 minutes on two shared
cores). In the prior 1024-QAM and prior 8-layer builds only its lane miter is
proved (450 s and 1,499 s): the two element copies of a prior build are not
merged before the proof, and level 1 gave no answer after 2 hours 32 minutes
(1024-QAM) and 22 minutes (8 layers) when it was stopped. The prior 8-layer
1024-QAM build was not run for m50. A copy of the lane miter that compares
the whole context at the imaginary levels fails in the prior build, so the
miter sees the bits the mutant fills. ``make mutants-equiv`` runs the
unfinished element tasks too and reports them as not proved.

Netlist checks
--------------

Two release steps check netlists. They are not part of the per-landing run.

``make equiv`` proves the routed netlist of every layout in
``syn/pnr/layouts.txt`` equal to its RTL with the equivalence checker, and
``make equiv-NAME`` does so for one layout. The reference is built from the
RTL with the layout's parameters. RAM macros are compared at their pins.
Registers need not match one to one, but every start state of the netlist
must behave as some start state of the RTL. Checks of ``anp_top`` hold
``rst_n`` low for the first two clock cycles, the two stages of the reset
synchronizer, and compare the designs from there on, so a start state that
no reset reaches is not compared. The unit checks name no reset. The flow writes the
routed netlist without fill, tap and decap cells, and the check also leaves
them out where a netlist holds them. Any other cell that the checker cannot
read fails the check. Only a proof passes. A difference, no answer within
the budget of one hour and 8 GB, a refused input and a missing netlist all
fail the target. ``make equiv-synth-NAME`` checks the synthesized netlist of
a layout in the same way. A copy of the routed ``regs`` netlist with one AND
gate changed to an OR gate was reported as not equivalent by the same check.

The result of each layout's check is given beside its layout in the README,
with ``EQUIV_PNR_DIR`` set to the build folder of the layout run. Every
layout was run and checked on the release RTL.

``make gate-test`` synthesizes the build of one layout row, ``top_small``
(``NUM_LANES=1``, ``KMAX=4`` and ``GROUPS_PER_BANK=64``) unless
``GATE_LAYOUT`` names another, and runs one top-level case on the netlist in
the simulator, ``k1`` unless ``GATE_CASE`` names another. The a-priori input
build is synthesized from the row ``top_small_prior``, the same parameters
with ``PRIOR_INPUT=1``, and runs ``prior_basic`` and ``prior_k1``, whose
priors the testbench drives on ``s_prior``. The ASAP7 cell models run without delays or timing
checks, and the RAM macros run on the models in ``rtl/common/models``. Every
register starts at X. A shell in ``dv/gate`` gives the netlist the name of
the top module, so ``tb_top`` runs unchanged and compares every output beat,
register read and statistics entry with the model's expected file. The
checker ``tb_gate_x_chk``, bound into ``tb_top``, asserts in every cycle from
the first one after reset is released that none of these outputs is X or Z:
``s_chan_tready``, ``s_samp_tready``, ``s_prior_tready``, ``m_out_tvalid``,
``pready``, ``pslverr``, ``irq``, ``m_out_tlast`` and ``m_out_tuser``. ``make
gate-test-rtl`` runs the same case and check on the RTL. In one run of
``prior_basic`` on the RTL outside make, with ``s_prior_tready`` forced to X
for three cycles, the checker reported the three cycles and the simulator
exited with 1, which fails the target.

The three cases pass on their netlists of the current RTL with every checked
output known (README, Netlist checks). ``m_out_tlast`` and ``m_out_tuser``
are held at zero while ``m_out_tvalid`` is low, which keeps them known before
the first output beat, because the output data register of ``anp_out_pack``
has no reset.

``make gate-equiv`` checks the netlist of ``make gate-test`` against the
RTL. On an earlier RTL it gave no answer, once within 7 GB after 610 s and
once after 2,037 s with 12 GB, so the netlist of the gate-level test is not
proved equal to the RTL. It was not run on the current RTL. The second
run found no relation between the registers and asks for the reset to be
named. The check of the routed ``top_small`` netlist, with the reset named,
also gave no answer (2,683 s, 10.2 GB peak), so no netlist of the top is
proved. Most of its units are proved in the layouts above.

The default build was not simulated at gate level. Its netlist has
1,812,016 cells, and its synthesis alone peaks at 12.5 GB (``make synth``),
more than the build machine could spare beside the other runs. No simulation
with cell delays was run. ``make gate-test-routed`` runs the same cases on
the routed netlist of the layout (``EQUIV_PNR_DIR`` set to its build
folder); on the final RTL ``k1`` passes on ``top_small`` and ``prior_basic``
and ``prior_k1`` on ``top_small_prior`` (README, Netlist checks).

The check of the reduced top's own logic found, in the first layouts of the
final RTL, output bits of the kept matrix store and search lane that the RTL
drives with zero and the routed netlist left without a driver, while the
next unit reads them. The synthesized netlist drives them from a tie cell
through buffers, and the floorplan's repair of tie fanout lost those buffers
at the kept module's ports. The gate-level tests had passed on those
netlists. The reduced tops are now laid out without that repair
(``syn/pnr/config.mk``), and the check of the top's own logic then proves
the layout's netlist (README, Netlist checks).

Measured results are in the README, each with the target that measured it.
