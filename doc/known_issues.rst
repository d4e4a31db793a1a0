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
   * - The top level has no layout
     - The reduced build of the ``top_small`` layout (``NUM_LANES=1 KMAX=4 GROUPS_PER_BANK=64``) synthesizes to 672,160 cells, 134,243 of them registers, and 122,688 um2, and meets 2.5 ns with 55 ps to spare by the synthesis tool's estimate (``make pnr-synth-top_small``). The flow could not finish it on the build machine in the time given, so the wiring between the units and the ports of ``anp_top`` have not been timed after layout.
   * - The QR unit and the matrix store are laid out at a reduced size
     - The full QR unit (216,307 cells) is laid out as its scaling stage and its first and last column steps. The matrix store at 1,024 groups a bank (80 macros of 2,048 x 39 bits in a die of 778 um) got a clock tree of 1.05 to 1.46 ns latency and 407 ps skew, which left hold at its input ports beyond repair and its read data 1.8 ns late at clock tree synthesis. It is laid out at 256 groups a bank. Note that the 2,048-word macros are half used at 1,024 groups
   * - ``m_out_tlast`` and ``m_out_tuser`` are unknown after reset until the first output beat
     - The output register of ``anp_out_pack`` (the data half of its skid buffer) has no reset, so a start from X leaves these outputs X while ``m_out_tvalid`` is low. AXI4-Stream ignores them then, but ``make gate-test`` requires every control output to be known and fails, on the netlist and on the RTL alike (``make gate-test-rtl``). A reset on the last and user bits of that register would remove the X
   * - The routed netlist of the top level has not been proved equal to the RTL
     - ``make equiv`` fails for ``top_small``, which has no layout. The other 15 layouts are proved
   * - The netlist of the gate-level test is not proved equal to the RTL
     - ``make gate-equiv`` on the 674,895-cell reduced top gave no answer, once within 7 GB after 610 s and once after 2,037 s with 12 GB. The second run found no relation between the registers of the netlist and the RTL and asks for the reset to be named (``rst_n`` held at 0), because without it the netlist may start in a state that the RTL lacks. The unit layouts were proved without it. The check has not been run with the reset given
   * - The gate-level test runs a reduced build, one case and no delays
     - The default build was not simulated at gate level, because its synthesis did not fit in the memory of the build machine beside the other runs. ``make gate-test`` runs case ``k1`` on the reduced build of the ``top_small`` layout with cell models that have no delays
   * - Synthesis meets 2.5 ns with no margin
     - ``make synth`` reports 0 ps to spare by the synthesis tool's layout estimate. The latest path is the 40-bit accumulate of a QR column step. The layouts of the first and last column steps meet the clock at the WC corner with 54 and 58 ps to spare (``make pnr-qr_step0``, ``make pnr-qr_step3``), and the rotation unit with 27 ps (``make pnr-rotate``). The full design has not been laid out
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
