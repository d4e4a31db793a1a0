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
     - Verilator ``-Wall`` and slang on the default build and the builds with one lane, hard output only and no 256-QAM. The waivers and their reasons are in ``lint/verilator.vlt``
   * - ``elab``
     - The synthesis front end reads each of the four builds and refuses latches, combinational loops, undriven and multiply driven nets
   * - ``formal``
     - The prove and bounded tasks of the proofs below, in parallel. ``make formal-cover`` runs their reachability covers, which are not part of the per-landing run
   * - ``coverage``
     - Every test that builds in Verilator runs there with line, branch and cover-point counting. Lines and branches of the synthesizable RTL must reach 90%, with the exclusions and their reasons in ``dv/coverage/exclusions.txt``
   * - ``mutants``
     - Every row of ``dv/mutants/mutants.tsv`` with status ``ci`` is applied to a copy of the tree and run against its tests. A mutant counts as killed only when a test fails in simulation. A build error or a wall-clock time-out is not a kill. Rows marked equivalent are proved by ``make mutants-equiv`` (eqy), which takes about an hour and a half and is not part of the per-landing run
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

Top-level tests
---------------

``dv/top/tb_top.sv`` reads the stimulus and expected files that
``dv/model/gen_top.py`` writes for one named case. It drives APB, ``s_chan``
and ``s_samp`` with random gaps, applies random ``m_out`` backpressure, and
checks every output beat, register read and statistics entry in order. The
DUT starts from a random state. An APB access and a stream beat are offered in
the first cycle after reset, and a cycle watchdog fails a hung test. The cases
cover the corner cases of the requirements and every framing row of the
interface specification, and they run on the default build, on one lane, on
the hard-output build and without 256-QAM.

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
     - A bank's descriptor is written only at its job start on a FREE bank and stays unchanged through FILL, READY and READ. The rotation unit starts each job with the descriptor written at that job's start. Bank states change only as specified (ingest, matrix store and rotation unit, 2 groups a bank)
     - 8 properties proved by PDR without a depth limit. Four more (QR writes only into a FILL bank, rotation reads only a READ bank, frees only from READY or READ, alternating rotation starts) are checked to depth 48 only

Netlist checks
--------------

Two release steps check netlists. They are not part of the per-landing run.

``make equiv`` proves the routed netlist of every layout in
``syn/pnr/layouts.txt`` equal to its RTL with the equivalence checker, and
``make equiv-NAME`` does so for one layout. The reference is built from the
RTL with the layout's parameters. RAM macros are compared at their pins.
Registers need not match one to one, but every start state of the netlist
must behave as some start state of the RTL. The flow writes the
routed netlist without fill, tap and decap cells, and the check also leaves
them out where a netlist holds them. Any other cell that the checker cannot
read fails the check. Only a proof passes. A difference, no answer within
the budget of one hour and 8 GB, a refused input and a missing netlist all
fail the target. ``make equiv-synth-NAME`` checks the synthesized netlist of
a layout in the same way. A copy of the routed ``regs`` netlist with one AND
gate changed to an OR gate was reported as not equivalent by the same check.

The results below were taken with ``EQUIV_PNR_DIR`` set to the build folder
of the layout run, each by ``make equiv-NAME``. Times are wall-clock times on
the shared build machine and vary with its load (``level_pe_imag`` took 58 s
in one run and 887 s in another).

.. list-table::
   :header-rows: 1
   :widths: 20 20 15 15 30

   * - Layout
     - Routed netlist
     - Result
     - Time
     - Note
   * - ``regs``
     - 4,136 cells
     - proved
     - 6 s
     -
   * - ``chan_ingest``
     - 1,409 cells
     - proved
     - 4 s
     -
   * - ``dispatch``
     - 11,432 cells, 14 macros
     - proved
     - 6 s
     -
   * - ``out_pack``
     - 5,086 cells
     - proved
     - 4 s
     - A copy of an earlier layout, written with its 2,793 fill, tap and decap cells, was proved too
   * - ``llr_gen``
     - 11,698 cells
     - proved
     - 15 s
     - An x of the reference is taken as don't care
   * - ``level_pe_top``
     - 31,177 cells
     - proved
     - 98 s
     -
   * - ``level_pe_cancel``
     - 46,605 cells
     - proved
     - 464 s
     -
   * - ``level_pe_imag``
     - 32,349 cells
     - proved
     - 887 s
     -
   * - ``sorter_c4``
     - 73,446 cells
     - proved
     - 111 s
     -
   * - ``sorter_c8``
     - 128,807 cells
     - proved
     - 64 s
     -
   * - ``matrix_store``
     - 35,439 cells, 98 macros
     - proved
     - 7 s
     - An x of the reference is taken as don't care
   * - ``rotate``
     - 92,518 cells
     - proved
     - 114 s
     - An x of the reference is taken as don't care
   * - ``qr_scale``
     - 36,549 cells
     - proved
     - 37 s
     -
   * - ``qr_step0``
     - 66,009 cells
     - proved
     - 102 s
     - An x of the reference is taken as don't care
   * - ``qr_step3``
     - 94,055 cells
     - proved
     - 138 s
     - An x of the reference is taken as don't care
   * - ``top_small``
     - none
     - failed
     -
     - The top level has no layout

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
statistics entry equal to the model's. The X check fails. ``m_out_tlast``
and ``m_out_tuser`` are unknown from the first cycle after reset is released
until the first output beat, in 411 of the 1,650 checked cycles, on the
netlist and on the RTL alike, because the output register of
``anp_out_pack`` has no reset. The other six outputs are known in every
checked cycle. The reduced top has 674,895 cells. Its synthesis took 505 s in one
run and 1,627 s in another under more load, and the simulation 25 s.

``make gate-equiv`` checks the same netlist against the RTL. It gave no
answer, once within 7 GB after 610 s and once after 2,037 s with 12 GB, so
the netlist of the gate-level test is not proved equal to the RTL. The second
run found no relation between the registers and asks for the reset to be
named. Most of its units are proved in the layouts above.

The default build was not simulated at gate level. Its netlist has about
1.8 million cells, and a synthesis of it was stopped when the build machine
ran out of memory beside the other runs. No simulation with cell delays was
run, and no routed netlist was simulated.

Measured results are in the README, each with the target that measured it.
