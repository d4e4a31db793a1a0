Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and worked concrete cases through it. A second review of the plan added
cases 14 and 15. Each row gives the failing case, its severity, the fix now in
the design and the test or run that covers it. A covering test named here is
declared in the test lists and runs in ``make test`` unless the known-issues
list says otherwise.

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
     - Element unit tests with QPSK and edge centres (``search_*``), block-order assertion in the element checker, top-level mixed-modulation case
   * - 2
     - At the imaginary level of layer 2, parents with different top-layer symbols have different interference, but the parent record had no room for the cancelled imaginary observation
     - high
     - The real level's survivors carry the imaginary residual to the imaginary level
     - Lane unit test on random non-diagonal R, top-level 4-layer non-diagonal case
   * - 3
     - The bank was freed when job N's last RE read its entry, and job N+2's descriptor then overwrote it while that RE was still in the rotation pipeline
     - high
     - The rotation unit copies the descriptor at job start and never reads the bank's copy again. READ ends when the last RE leaves the rotation unit
     - Rotation unit test with back-to-back short jobs changing K and modulation, checked per RE against the model
   * - 4
     - Job J+1's first beat changed the active set while J's last groups were in the QR pipeline
     - high
     - Each matrix carries its bank index and the QR unit reads only that bank's descriptor
     - QR unit test with the descriptors of both banks differing, top-level back-to-back case
   * - 5
     - A commit armed the live shadow set, so a later write reached a job unchecked. A commit in the job-start cycle had no priority. After reset a job could run on unchecked reset values
     - high
     - A checked pending set is armed at commit. A same-cycle commit counts as later. After reset ``s_chan`` waits for the first accepted commit
     - Register unit tests (``regs_*``)
   * - 6
     - Count-only framing never resynchronized after one lost beat or one early ``tlast``
     - high
     - Groups and jobs realign on ``tlast``, the last-group flag and the slot number, with defined padding or dropping and a sticky framing error
     - Ingest and rotation framing tests, each followed by a clean job
   * - 7
     - At K=32 on 2x2 16-QAM the noise-augmented metric moved decisions away from ML at any K
     - high
     - The QR unit stores beta and rho per layer. The search adds beta (S^2 - s^2) to each increment and slices with rho, so leaf PEDs are the ML metric plus a constant and stay monotone
     - ML equality check of the model against exhaustive search (``model_independent``), monotone-PED assertion in the lane checker
   * - 8
     - Four children per parent at the top layer lost the sent symbol whenever the top-layer noise exceeded three to four half-spacings
     - high
     - The top layer takes 8 children per parent and the others 4. The caps are parameters checked against a full K-best in the model
     - Cap check in ``model_independent``, accuracy run ``make accuracy``
   * - 9
     - At 3,276 subcarriers, group sizes 1 to 3 need more than 1,024 groups
     - medium
     - Such a commit is refused, and the limit stands in the known-issues list
     - Register unit test of a refused commit at size 3 with 3,276 subcarriers
   * - 10
     - Per-job statistics were overwritten by the next short job before software read them, and a set met its clear
     - medium
     - Statistics FIFO of 8 entries with an overflow bit. A set wins over a same-cycle clear
     - Register unit tests of the FIFO and of a set in the cycle of its clear
   * - 11
     - H = 0 with zero noise had no leading one for the exponent and a noise scale of 1/0
     - medium
     - Zero largest norm gives exponent 0. Zero noise gives the largest noise scale with a saturating LLR product
     - QR unit test on zero and rank-deficient channels with zero noise
   * - 12
     - The element as first written took 9 stages and put the K=16 latency at exactly 200 cycles
     - medium
     - One stage compares with every grid point, so the element keeps 7 to 8 stages
     - Lane latency measurement in the lane unit test
   * - 13
     - With 2 layers the used layers sat at levels 4 to 7, so a 2-layer 64-QAM job's top layer got the 4-child cap
     - medium
     - The layer detected j-th always sits at levels 2j and 2j+1, and the bottom levels pass their list on
     - Lane unit tests at 1 to 4 layers
   * - 14
     - One missing ``tlast``, a missing last-group flag or a reset in traffic paired every later slot's samples with the wrong slot's channel, with no further error
     - high
     - Both inputs carry the slot number in ``tuser``. A bank keeps its job's slot number. The rotation unit drops older samples and discards a bank whose samples never came. A slot change ends dropping and closes an open job
     - Ingest and rotation framing tests with slot changes
   * - 15
     - At K=32 on 2x2 16-QAM, level 2 kept 32 of 64 candidates and could prune the ML path, because its imaginary error appears only at level 3
     - high
     - With 2 layers and K at least twice the top layer's points, level 2 takes only the 2 nearest children a parent, so every top-layer symbol survives with its nearest real child
     - Adversarial case in ``model_independent``, element unit test of the narrow rule
