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
   * - Place and route, equivalence of the routed netlist and the gate-level test have not been run
     - ``make pnr`` and the netlist checks are release steps that are not built yet. Only ``make synth`` has been run, on the full-size design
   * - Synthesis misses 2.5 ns by 24 ps in its layout estimate
     - ``make synth`` reports the default build missing the clock by 24 ps (1.0%), within the 3% by which a layout departs from the estimate. The latest path lies in the level element of search level 6, from register ``mul_w`` to register ``grid_above``. The run names a higher effort or a build for speed as the usual remedy, which has not been tried
   * - Synthesis of the one-lane and 4-bit LLR builds has not been run to the end
     - Each full run needs about 11 GB of memory, and runs on the shared build machine were stopped by the kernel when memory ran out, so they are run one at a time and these two did not finish in time. The back-end units have been synthesized on their own at LLR_W=4
   * - Four properties of the configuration proof are bounded
     - QR writes only into a FILL bank, rotation reads only a READ bank, frees only from READY or READ, and alternating rotation starts are checked to depth 48 only, because the induction does not close without further invariants. The other eight properties of that proof are unbounded
   * - Latency is measured in the throughput cases only
     - The model's expected files do not tie an output beat to the sample beat it came from, so cases that drop samples or add pad REs are not measured
   * - The QR saturation clamps and the rotation shift clamps are not reached from the ports
     - The exponent bounds every column norm, so the 18-bit and 16-bit clamps of the QR unit do not act for any input, and the coverage run shows their arms and the rotation shift clamps as not taken
   * - The sorter and element testbenches print the pass line even when a checker assertion fires
     - The simulator then exits with 1, and the test runner counts that as a failure, so no failing run is reported as passed
   * - Coverage runs start from zero state
     - Verilator starts every variable at zero, so the random start state of the simulation runs is not part of the coverage figures
   * - ML equality at K=32 is checked on the model's vectors, not on the top-level case's
     - ``top_ml_k32`` checks the RTL bit for bit against the model on 2x2 QPSK and 16-QAM at K=32, and ``model_independent`` checks the model against exhaustive ML on 14,000 other vectors. The top-level case's own vectors are not searched exhaustively
   * - Top-level resets are applied with no vector inside the block
     - The model cannot say which beats in flight leave before a reset, so the top-level cases drain the block before they reset it, with a sample job still open on the input. Reset with data in flight is tested in the unit tests of the register file, the QR unit, the rotation unit, the ingest and the matrix store
   * - Mutant m05 survives and is marked open
     - It is believed equivalent. It copies the level element's stage parameters on every valid cycle instead of on the first, which gives every valid parent the same parameters, but the equivalence check reports a difference on an internal signal after a reset with parents in flight that is not yet explained. The two waivers the mutant rules allow are taken by m03 and m13
   * - ``s_chan_tready`` and ``s_samp_tready`` depend on the offered beat's slot number
     - Both inputs compare the slot number in ``tuser`` in the same cycle, so each port has a combinational path from ``tuser`` to ``tready``. AXI4-Stream allows it, but the input and output delays of the constraints must leave room for it, and layout has not checked that yet
