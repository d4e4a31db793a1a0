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
order and ends with the test count.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - What it checks
   * - ``lint``
     - Verilator ``-Wall`` and slang on the default build and the builds with one lane, hard output only, no 256-QAM and 4-bit LLRs. The waivers and their reasons are in ``lint/verilator.vlt``
   * - ``elab``
     - The synthesis front end reads each of the five builds and refuses latches, combinational loops, undriven and multiply driven nets
   * - ``formal``
     - The prove and bounded tasks of the proofs below, in parallel. ``make formal-cover`` runs their reachability covers, which are not part of the per-landing run
   * - ``coverage``
     - Every test that builds in Verilator runs there with line, branch and cover-point counting. Lines and branches of the synthesizable RTL must reach 90%, with the exclusions and their reasons in ``dv/coverage/exclusions.txt``
   * - ``mutants``
     - Every row of ``dv/mutants/mutants.tsv`` with status ``ci`` is applied to a copy of the tree and run against its tests. A mutant counts as killed only when a test fails in simulation. A build error or a wall-clock time-out is not a kill. Rows marked equivalent are proved by ``make mutants-equiv``, which takes about an hour and a half and is not part of the per-landing run. ``python3 dv/mutants/mutants.py equiv ID`` proves one row
   * - ``test``
     - Every declared test. Unit tests of each area, the model's independent checks (``model_independent``), the simulation forms of the proofs (``formal_sim_*``) and the top-level cases (``top_*``)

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

Top-level tests
---------------

``dv/top/tb_top.sv`` reads the stimulus and expected files that
``dv/model/gen_top.py`` writes for one named case. It drives APB, ``s_chan``
and ``s_samp`` with random gaps, applies random ``m_out`` backpressure, and
checks every output beat, register read and statistics entry in order. The
DUT starts from a random state, and a cycle watchdog fails a hung test. The
cases cover the corner cases of the requirements and every framing row of the
interface specification, and they run on the default build, on one lane, on
the hard-output build, with 4-bit LLRs and without 256-QAM.

The cases of the build without 256-QAM mix QPSK, 16-QAM and 64-QAM across the
layers of one vector at K=32 and at K=1, with 1 to 4 layers, 256-QAM on unused
layers and jobs that overlap. The expected LLR slots and hard bits 8l+6 and
8l+7 of every layer l are zero in that build. One case commits 256-QAM on a used layer and checks that
the commit is refused with COMMIT_ERR bit 3 and that the following jobs run
with the configuration committed before it. The 4-bit LLR case also checks
that an LLR_CLIP above 7 is refused, and the hard-output cases check that the
clipped flag and STAT_CLIP stay zero and that LLR_CLIP is not checked.

The stream drivers and ``m_out_tready`` change one time unit after the rising
edge, and the APB signals at the falling edge. A stream with ``tvalid`` low
carries random ``tdata``, ``tuser`` and ``tlast``. Every case fails when
``s_chan_tready`` or ``s_samp_tready`` changes while ``rst_n`` is high at a
time other than that of a rising edge, which can only come from a
combinational path from an input port. ``+ready_check=0`` turns this check off.

With ``+measure`` the testbench prints the issue interval, the ``s_samp``
stall cycles and the latency from each sample's handshake to its output beat.
``+latency_limit=N`` also fails the test when a latency exceeds N cycles, and
``+stall_free`` when ``s_samp`` is refused after the first eighth of its beats.

Every reset is checked against the Reset section of the interface
specification. ``s_chan_tready``, ``s_samp_tready``, ``m_out_tvalid``,
``pready`` and ``irq`` must be low one time step after ``rst_n`` falls, at
every clock edge while it is low and at the first two edges after it rises.
After the reset, ``irq`` must stay low until IRQ_ENABLE is written, and
``m_out_tvalid`` until an ``s_samp`` beat has been taken. In the first cycle
after every reset an APB access is started and a beat is offered on
``s_chan`` and on ``s_samp``, where the following events allow it.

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

Before the reset, ``m_out`` beats must follow the model's stream for that
traffic. At the reset, the testbench drops the stimulus beats not yet taken
and the expected beats that did not leave. After it, every ``m_out`` beat
must carry the job id of a job started after the reset and match the model
bit for bit, and register reads check that the control registers, the
configuration sets, JOB_INFO and the statistics FIFO are back at their reset
values. The sources then carry on where they stopped. Samples of the old
jobs are dropped by the slot rule, and in ``top_reset_chan`` the interrupted
channel group is taken as the first group of a new job and realigned by
``tlast``.

Each of these checks was seen to fail once against a deliberately wrong
expectation in the testbench or the case writer.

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
     - Proved by k-induction, depth 16, for 2 and 4 children a parent
   * - ``reorder``
     - Results leave in input order, nothing is lost or duplicated, and each leaves within 18 cycles of acceptance (2 lanes, result FIFOs of 2, lane latency up to 3, output ready at least every 2 cycles)
     - Proved by k-induction, depth 24
   * - ``config``
     - A bank's descriptor is written only at its job start on a FREE bank and stays unchanged through FILL, READY and READ. The rotation unit starts each job with the descriptor written at that job's start. Bank states change only as specified. The QR unit writes only into a FILL bank, the rotation unit reads only a READ bank and frees only a READY or READ bank, and its starts and skips alternate between the banks (ingest, matrix store and rotation unit, 2 groups a bank)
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
1.8, 1.0, 0.3 and 4.0 minutes, and no task used more than 3 minutes of
processor time in any run.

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
   * - ``a_ingest_idle``, ``a_ingest_pad``, ``a_ingest_switch``, ``a_ingest_drop``
     - Without an open job the ingest is at beat 0 of group 0 and not dropping. Padding runs only inside an open group, a slot change pads, and dropping waits at beat 0
   * - ``a_read_owned``
     - A READ bank belongs either to the open rotation job or to a job that has ended and whose last vector has not left, and no other bank has either
   * - ``a_free_done``
     - A READ bank is freed only after its job has ended

The invariants name these signals besides the ports: the job state of the
ingest (``job_open_q``, ``job_bank_q``, ``next_bank_q``, ``group_q``,
``beat_q``, ``pad_q``, ``switch_q``, ``drop_q``) and its output skid
(``out_valid_q``, ``skid_valid_q``, the beat and bank fields of
``skid_data_q``), ``closed_q`` and ``groups_q`` of each store bank, and the
job state of the rotation unit (``job_open_q``, ``job_bank_q``,
``next_bank_q``). ``formal_sim_config`` runs the properties and the invariants
as concurrent SVA under random traffic.

Mutant ``m05`` is proved by a SymbiYosys miter of the original and the mutated
level element instead of eqy, one task each for levels 2, 4 and 6. The mutant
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
with ``EQUIV_PNR_DIR`` set to the build folder of the layout run. Layouts
that were not run again after a later RTL change of their unit were checked
against the RTL as it now stands, so every proved layout holds for the
current RTL.

``make gate-test`` synthesizes the top with ``NUM_LANES=1``, ``KMAX=4`` and
``GROUPS_PER_BANK=64``, the build of the ``top_small`` layout, and runs the
top-level case ``k1`` on the netlist in the simulator. The ASAP7 cell models
run without delays or timing checks, and the RAM macros run on the models in
``rtl/common/models``. Every register starts at X. A shell in ``dv/gate``
gives the netlist the name of the top module, so ``tb_top`` runs unchanged.
The checker ``tb_gate_x_chk``, bound into ``tb_top``, asserts in every cycle
from the first one after reset is released that none of these outputs is X
or Z: ``s_chan_tready``, ``s_samp_tready``, ``m_out_tvalid``, ``pready``,
``pslverr``, ``irq``, ``m_out_tlast`` and ``m_out_tuser``. ``make
gate-test-rtl`` runs the same case and check on the RTL.

The case passes on the netlist, with every output beat, register read and
statistics entry equal to the model's, and every checked output is known in
each of the 1,657 checked cycles (``make gate-test``, synthesis 286 s and
simulation 26 s on the loaded build machine). ``m_out_tlast`` and
``m_out_tuser`` are held at zero while ``m_out_tvalid`` is low, which keeps
them known before the first output beat, because the output data register of
``anp_out_pack`` has no reset.

``make gate-equiv`` checks the same netlist against the RTL. It gave no
answer, once within 7 GB after 610 s and once after 2,037 s with 12 GB, so
the netlist of the gate-level test is not proved equal to the RTL. The second
run found no relation between the registers and asks for the reset to be
named. The check of the routed ``top_small`` netlist, with the reset named,
also gave no answer (2,683 s, 10.2 GB peak), so no netlist of the top is
proved. Most of its units are proved in the layouts above.

The default build was not simulated at gate level. Its netlist has
1,812,016 cells, and its synthesis alone peaks at 12.5 GB (``make synth``),
more than the build machine could spare beside the other runs. No simulation with cell delays was
run, and no routed netlist was simulated.

Measured results are in the README, each with the target that measured it.
