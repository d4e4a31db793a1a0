Arnprior-MIMO microarchitecture
===============================

The block is a chain of units in one clock domain. Shared types and widths are
in ``anp_pkg``. Signals between units are named
``source_destination_meaning``. This page lists what passes between units.
The port-level behaviour is in the interface specification.

.. code-block:: text

   APB ---> anp_regs ------------------------------------------------+--> irq
              | cfg, job id, enables             statistics push    ^
              v                                                      |
   s_chan -> anp_chan_ingest --beats--> anp_qr --entries--> anp_matrix_store
              | start, close (descriptor, groups sent)   (2 banks)   |
              +------------------------------------------>           |
                                                    entry, state     |
   s_samp, s_prior ---------------------------> anp_rotate           |
                                                    | vec_t          |
                                               anp_dispatch          |
                                        lane 0 |          | lane 1   |
                                anp_search_lane      anp_search_lane |
                                   anp_llr_gen         anp_llr_gen   |
                                               |          |          |
                                          anp_dispatch (reorder)     |
                                                    | result_t       |
                                               anp_out_pack ---------+--> m_out

Input stages
------------

``anp_input_stage`` sits between each input port and its unit, two beats deep
on ``s_chan`` (an ``anp_fifo``) and one beat on ``s_samp`` (a register), or two
beats (an ``anp_fifo``) in the a-priori input build. Its ``tready`` is a
flop, loaded with the unit's enable and with the room the stage will have
after the cycle's transfers. The units derive the enable from their own
registers and from the beat at the stage output.
``ingest_chan_enable`` depends on ENABLE, CONFIGURED and the pad state only,
so beats that the framing rules drop pass without a bank, and the stage depth
limits a new job's beats that wait for a FREE bank to two.
``rot_samp_enable`` depends on ENABLE, the occupancy of the output queue
(``FIFO_DEPTH``, 6 vectors) and the job state
after the cycle's transfers: the open job, or the READY state of the bank
that is next once this cycle's job start or bank skip is counted. The RE that
ends a job therefore lowers the ready in the same cycle. The unit's own ready
toward the stage still compares the slot number of the beat at the stage
output, so the slot and framing logic is unchanged. One beat is enough on
``s_samp`` because the rotation unit takes at most one RE every 2 cycles, and a
second would only hold samples longer while the search lanes are busy.

The queue's 6 vectors cover the multiplier's pipeline at one vector every 2
cycles, which a single lane needs at K up to 4. A single lane at K=16 takes a
vector every 8 cycles, and a full queue ahead of each sample would then add
about 40 cycles of latency. A one-lane build therefore admits a sample of a job
with K above 12 only while at most one vector is queued (``queue_limit``,
``SLOW_K``), which keeps both the lane's rate at every K and the latency at
K=16. The limit follows the job of the next beat (``k_after``): the job open
after the cycle, or else the job of the bank that is next, so the first
samples of a K=16 job after a job of smaller K wait at the source until the
earlier job's queue has drained to one vector.

The a-priori input build keeps a second ``s_samp`` beat, so that neither
stream waits while the other's beat of the RE is on its way. The rotation unit
sees only the beat at the stage output and whether a second one waits behind
it (``samp_rot_behind``). ``rot_samp_enable`` counts a beat left waiting at
the output against the queue room (``queue_ahead``) beside the queued vectors
and one issued in the cycle before, as the build without the option does; a
beat behind it fills the stage, which then takes none. The enable is low in a
cycle in which a beat leaves with a second behind it (``behind_moves``), so
the decision is always taken from a beat that the unit sees. A beat left
waiting at the output admits one behind it only when its job is open or
starting and the slot number matches (``head_unplaced``), and closes the job
for the beat behind when it is that job's last RE by count or ``tlast``, or
the only RE of a job starting in the cycle (``head_ends``). The stage still
takes at most one beat every 2 cycles, so the cycle lost after a departure
with a beat behind costs no rate.

The a-priori input build has a third stage on ``s_prior``, two beats deep like
that build's ``s_samp`` stage. Both are built with ``SPACED`` set, which holds
``tready`` low in the cycle after a take, so each takes at most one beat every
2 cycles, the rate of the rotation unit. A one-beat stage has that rate by its
depth, because it takes a beat only into an empty register. Its enable
``rot_prior_enable`` is ENABLE, so beats that the rotation unit does not take
yet, such as priors sent ahead of their job, wait in the stage and at the
source. A build without the option has no stage and holds ``s_prior_tready``
low.

Register file and channel framing
---------------------------------

``anp_regs`` offers the configuration that a job starting in the current cycle
takes (the pending set when armed, else the active set) and its job id.

The shadow set holds the register fields as written, with MODn and the Q1024
bits of CFG3 kept apart. An accepted commit forms the pending ``cfg_t`` from
them. ``modulation[n]`` is ``MOD_QAM1024`` (code 4) when Q1024 bit n is set,
else MODn extended with a zero, and ``noise_exp`` is NOISE_EXP. In a build
without ``QAM1024`` the register file never forms code 4 and ties
``noise_exp`` to zero whatever CFG3 holds, so synthesis removes the top
modulation bit and the noise exponent from the pending and active sets. CFG3
and BUILD1 are decoded in every build, and CFG3 reads back its Q1024 and
NOISE_EXP fields as written in every build.

.. list-table:: CFG3 and BUILD1 at commit and read
   :header-rows: 1
   :widths: 34 33 33

   * - Field
     - Build without ``QAM1024``
     - 1024-QAM build
   * - Q1024 bit n, layer n used
     - Refused, COMMIT_ERR bit 8
     - ``modulation[n]`` is code 4
   * - Q1024 bit n, layer n unused
     - Not checked, ``modulation[n]`` from MODn
     - ``modulation[n]`` is code 4, which no unit reads
   * - NOISE_EXP not zero
     - Refused, COMMIT_ERR bit 9
     - Taken into ``noise_exp``
   * - BUILD1
     - Reads 0
     - Reads 1

A refused commit leaves the pending set, its arm and the active set as they
were, so a 1024-QAM request never reaches a job of a build without
``QAM1024``.

The 256-QAM check (COMMIT_ERR bit 3) reads MODn as in release 1.0 in a build
without ``QAM1024``, also on a layer whose Q1024 bit is set. Such a layer with
MODn = 3 in a build without ``QAM256`` therefore gives bits 3 and 8 together.
In the 1024-QAM build a layer with its Q1024 bit set is never refused for its
MODn.

The fields of the 8-layer option (LAYERS bit 3, Q1024 bits 4 to 7 and MOD4 to
MOD7 in CFG4) are stored, read back and decoded in every build. The commit
checks run over all eight layers, a layer being used when its index is below
LAYERS, and LAYERS above ``LAYERS_MAX`` is refused with COMMIT_ERR bit 1.
Because no accepted commit has more layers than ``LAYERS_MAX``, the pending
``cfg_t`` takes only the low ``$clog2(LAYERS_MAX + 1)`` bits of LAYERS and
code 0 for ``modulation[n]`` with n at or above ``LAYERS_MAX``. In the default
build synthesis therefore keeps four layers and a 3-bit count in the pending
and active sets, and only the shadow set grows, by 13 bits.

.. list-table:: Fields of the 8-layer option at commit and read
   :header-rows: 1
   :widths: 34 33 33

   * - Field
     - Default build
     - 8-layer build
   * - LAYERS 5 to 8
     - Refused, COMMIT_ERR bit 1
     - Accepted
   * - MODn or Q1024 bit n, n from 4 to 7
     - Checked only with LAYERS above n, which is refused, and never in
       ``cfg_t``
     - Checked when layer n is used, ``modulation[n]`` as for layers 0 to 3
   * - BUILD1 bit 1 (LAYERS8)
     - Reads 0
     - Reads 1
   * - STAT_CLIP
     - 24 bits
     - 27 bits

The output packer delivers each job's clip count on 27 bits
(``STAT_CNT_W_MAX``) in every build and saturates it at
``stat_cnt_width(LAYERS_MAX)`` bits. The statistics FIFO stores that many bits,
and the packer drives the upper three bits zero in the default build.

PRIOR_EN (CFG3 bit 12), the PRIOR_FRAME status bit and its enable, COMMIT_ERR
bit 10 and BUILD1 bit 2 are decoded in every build. An accepted commit takes
PRIOR_EN into ``cfg_t.prior_en`` only in the a-priori input build. That build
also fills ``prior_rm`` and ``prior_rf`` from a constant table of 256 entries
indexed by the shadow LLR_SCALE (rm and f as the interface specification
defines them, both zero for LLR_SCALE 0), so the factor is ready in the commit
cycle and no divider sits behind LLR_SCALE. A build without the option
generates no table and holds the three fields at zero.

.. list-table:: Fields of the a-priori input option at commit and read
   :header-rows: 1
   :widths: 34 33 33

   * - Field
     - Build without ``PRIOR_INPUT``
     - A-priori input build
   * - PRIOR_EN set
     - Refused, COMMIT_ERR bit 10
     - ``cfg_t.prior_en`` set, refused with COMMIT_ERR bit 10 when LLR_SCALE
       is 0
   * - ``prior_rm``, ``prior_rf``
     - Zero
     - From the table of LLR_SCALE
   * - IRQ_STATUS bit 7 (PRIOR_FRAME)
     - Never set
     - Set by ``rot_regs_prior_err``
   * - BUILD1 bit 2 (PRIOR_INPUT)
     - Reads 0
     - Reads 1

``anp_chan_ingest_frame`` holds the only copy of the ``s_chan`` job framing.
It applies the framing rules of the interface specification (slot numbers,
beat count, ``tlast``, the last-group flag and the group count) to each beat
in the cycle in which the port accepts it. For a new job's first beat it
pulses the register file's job start in that cycle, and the register file
updates the active set, the arm and the job id on that pulse. Its decisions
for the beat form a ``chan_mark_t``, which enters the ``s_chan`` stage with
the beat's ``tdata``, noise and slot number and with the configuration and job
id that the register file offers in that cycle. The last-group flag is read at
the port only and does not enter the stage. ``tlast`` is read at the port only.

.. list-table:: Fields of ``chan_mark_t``
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Set for a beat that
   * - ``start``
     - Starts a job: its slot number differs from the open job's, or no job is
       open and it is not the slot number of the job that closed last
   * - ``drop``
     - Is dropped: the slot number of the job that closed last with no job
       open, or a beat after a group's last beat without ``tlast`` up to the
       next ``tlast``
   * - ``last_group``
     - Belongs to the job's last group, by the last-group flag of the group's
       first beat or by the group count
   * - ``early_end``
     - Carries ``tlast`` before the group's last beat
   * - ``error``
     - Has a framing error of its own: ``tlast`` early or missing, a
       last-group flag that differs from the group count, or a dropped old
       slot number

The ingest keeps only what it needs to send the beats: the open job's bank,
the beat and group counters, the pad state and the noise and last-group mark
of the open group. It takes a ``start`` beat when no job is open, the next
bank is FREE and there is room toward the QR unit, and writes the descriptor
(``desc_t``) from the beat's configuration, job id and slot number into the
bank in that cycle. A ``start`` beat that finds a job open is a slot change.
It raises ``CHAN_FRAME`` and closes the open job, after padding the open group
if that group has begun, and is taken afterwards. A ``drop`` beat is taken at
once whatever the bank states. After an ``early_end`` beat the ingest pads the
group to its full count. A group's end closes the job when its first beat was marked
``last_group``. The ingest raises ``error`` as a framing error when it takes
the beat. Its bound checker requires the marks to agree with its own job
state: a ``start`` beat is taken only with no job open and carries a slot
number other than the previous job's, every other beat carries the slot
number of the job started last, and ``last_group`` is the same on every beat
of a group.

The framing and the ingest count ``beats_per_group(LAYERS_MAX)`` beats a
group, 32 in the default build and 64 in the 8-layer build, so a group's last
beat is beat 31 or beat 63. The beat counters have 5 or 6 bits.

``regs_ingest_enable`` is ENABLE and CONFIGURED. ``regs_rot_enable`` is
ENABLE. Framing errors, job skips and statistics arrive as single-cycle
pulses.

Ingest, QR unit and matrix store
--------------------------------

The ingest sends exactly ``beats_per_group(LAYERS_MAX)`` beats a group to the QR unit in beat order
(``ingest_qr_valid``, ``qr_ingest_ready``, ``ingest_qr_data``,
``ingest_qr_beat``, ``ingest_qr_noise``, ``ingest_qr_tag``), inserting zero
beats itself where a group ended early. ``ingest_qr_beat`` has 6 bits in
every build, and the default build drives its top bit zero, so the QR unit
has one port shape in both builds. The tag (``mtag_t``) names the bank
and the group index. The QR unit accepts a group every 32 cycles.

The ingest opens a job with ``ingest_store_start``,
``ingest_store_start_bank`` and ``ingest_store_desc`` before its first group
reaches the QR unit, and closes it with ``ingest_store_close``,
``ingest_store_close_bank`` and ``ingest_store_groups`` (the number of groups
sent) after the last one. The store moves the bank
from FILL to READY once it is closed and the QR unit has written as many
groups as were sent. The QR unit reads the modulation, layers and antennas,
and in the 1024-QAM build the noise exponent,
from ``store_bank_desc[tag.bank]`` and writes a ``grp_entry_t`` with
``qr_store_valid``, bank and group. It is never stalled by the store.

Each column step of the QR unit keeps the working matrix of two groups in two
RAMs, one of 16 words for the antenna rows and one of 8 words for the noise
rows, so that every row address stays inside its RAM.

A column step makes two passes over the rows of a group once the pivot and
the reciprocal square root of its norm are known. Pass 1 forms q from the
pivot column and accumulates r over all 12 rows, and pass 2 reads the rows
again and sends ``a - rnd(q * r, 12)`` to the next step. The passes share the
RAM read port and the four multipliers of every layer, so pass 2 must end
before the next group's pass 1 starts, 32 cycles after the current one.

.. list-table::
   :header-rows: 1
   :widths: 15 35 50

   * - Stage
     - Registers
     - Work
   * - q product
     - ``qprod_re_q``, ``qprod_im_q``
     - Pivot entry of the row times the reciprocal square root
   * - q
     - ``q_q``, ``q_conj_im_q``
     - q rounded and saturated to 16 bits, and -q.im beside it
   * - Product
     - ``prod_rr_q``, ``prod_ii_q``, ``prod_ri_q``, ``prod_ir_q``,
       ``prod_keep_q``, ``prod_half_q``
     - The four real products of every layer, ``conj(q) * a`` in pass 1 and
       ``q * t`` in pass 2, with the choice of accumulator base
   * - Sum
     - ``sum_re_q``, ``sum_im_q``
     - ``rr - ii`` and ``ri + ir`` added to the base

The base is the running sum on rows 1 to 11 of pass 1 and the rounding
constant elsewhere (2^15 on row 0 of pass 1, 2^11 in pass 2, in the default
build). Because pass 1
multiplies by the conjugate, both passes share one sign pattern and the sum
stage holds no select on the pass. The q stage rounds the bitwise inverse of
the product with the same constant as q, which gives exactly -q.im, and clamps
it to the mirrored range of -32767 to 32768.

The QR and rotation units are the same in every build without ``QAM1024``, because none of their
widths exists only for 256-QAM: the largest normalization constant (46341, for
QPSK) sets the scaling product and the column powers, and the smallest nonzero
inputs of any modulation reach the top of the exponent range, which sets the
shift ranges, so 256-QAM adds only the constant 5026 to the constant select.

The scaling stage also marks a group in which some component of A24 is not
zero, which gives a weak matrix (every ``T`` zero) the exponent 13 instead of 0.
The mark is read only when every ``T`` is zero, so it is formed from the low byte
of each registered A24 component and of each noise row. It is collected over
the beats beside the column powers, registered with the column totals and
held through the two compare stages, so the exponent is formed in the same
cycle as before and neither the interval nor the latency changes.

In the 1024-QAM build the scaling stage adds the noise exponent NE and the PED
unit. The root of the noise is taken as ``ISQRT((noise << NE[0]) << 26)``, one
bit pair wider than in the default build, and shifted right by ``ceil(NE/2)``
in one more register, which equals ``ISQRT(noise << (26 - NE))``. The noise
rows therefore arrive two cycles later than in the default build. That is
still after the previous group's last read of them and before the column
powers need them, so the interval of 32 cycles and the latency from beat 0 to
the entry write (230 cycles in the unit testbench) are unchanged. When the reciprocal square root
of the noise is ready, the stage registers ``11 + NE - bitlen(noise)`` and
``41 - 2s - NE`` while the group's noise and descriptor are still held. In the
cycle that writes the group state, the exponent g turns them into the PED unit
and the noise-scale exponent. The scaling hands the PED unit on in
``qr_ctx_t``. The column steps pass the group state of release 1.0
(``step_ctx_t``) and, in the 1024-QAM build only, the PED unit above it
(``step_ctx_width``), which reaches ``grp_entry_t.ped_unit``. A default
build's steps therefore hold the release's state registers and ports. The
default build masks the modulation codes to 2 bits and drives the PED unit of
the entry to zero, so that synthesis removes the new terms there.

The 1024-QAM build also gives the projection two more fraction bits of r.
At the end of pass 1 each column step registers t (18 bits, LSB 2^-17) beside
the stored r, and pass 2 and the norm downdate take t where the default build
takes r. Both are rounded from the same sums: the base of row 0 of pass 1 is
the rounding constant of t (2^13), and r and the diagonal add the difference
to 2^15 before their shift by 16. Pass 2 rounds at 2^13 and shifts by 14, and
the downdate subtracts ``|t|^2`` without a shift. Because t fits the 18-bit
operand that carries a in pass 1, the multipliers, the accumulators and the
row RAMs keep their widths, and the latency is unchanged. In the default
build t is the stored r itself and the added difference is zero, so that
build synthesizes to the same QR netlist as before t was added.

The scaling stage, the column steps and their state types are sized from
``LAYERS_MAX``. A build with ``LAYERS_MAX`` = 4 keeps the four column steps,
their 2-bit permutation entries and their registers, and drives the fields of
``grp_entry_t`` beyond four steps and six off-diagonal entries to zero. The
beat index ``ingest_qr_beat`` is 6 bits wide in every build, and a build
with ``LAYERS_MAX`` = 4 does not read its top bit.

The 8-layer build (``LAYERS_MAX`` = 8) has eight column steps on a working
matrix of 16 rows, with antenna rows 0 to 7 and noise rows 8 to 15. A group
is 64 beats, and the unit takes one every 64 cycles whatever the job's layer
count. Each step keeps the schedule of one row a cycle, so its multiplier set
has four real multipliers for each of the 8 layers, 32 in all, and each pass
takes 16 cycles. Both passes grow by 4 rows while the interval grows by 32
cycles, so pass 2 still ends before the next group's pass 1. The row RAMs of a
step hold 16 words of 8 layers, one RAM for the antenna rows and one for the
noise rows. The entry is written 519 cycles after beat 0 in the unit
testbench.

The pivot of 8 norms and the largest of 8 column powers are each found in
three compare stages (pairs, pairs of pairs, last), one compare a stage, where
the default build has two. The 8-layer build therefore has one more cycle in
the scaling stage and in each column step.

With 16 rows the noise rows 14 and 15 leave the scaling stage after the next
group, offered back to back, has formed its own noise rows. The 8-layer build
therefore emits the noise rows from a copy taken with the group's last beat.

For a job of 5 to 8 layers the noise-scale exponent is ``E - 1`` (``c`` = 1).
The scaling stage subtracts c from the finished exponent in the cycle that
writes the group state, using the layer count held with the group's last
beat. The PED unit of the 1024-QAM build is formed as in the build without
the option.

Synthesized on its own, each column step of the default and the 1024-QAM
build gives the same netlist as before the option was added. The scaling
stage differs slightly, because its descriptor input follows the wider shared
types.

In the a-priori input build the QR unit also forms the prior weight and the
signed PED unit of each group beside the scaling, as set out under A-priori
input build. The interval and the latency to the entry write do not change.

Rotation and store
------------------

The rotation unit starts a job with ``rot_store_start`` and
``rot_store_start_bank`` (READY to READ), copies ``store_bank_desc`` into its
own registers, and frees the bank with ``rot_store_free`` and
``rot_store_free_bank`` when the job's last RE has left it, or when it
discards a READY bank. It emits ``vec_t`` (one rotated observation for each
layer of the build and the vector context ``vctx_t``) with valid and ready,
at most one every 2 cycles. In the a-priori input build the RE's priors
(``rot_disp_prior``) and codes (``rot_disp_code``) leave beside it with the
same valid and ready.

The store registers the read data after its bank select, so an entry reaches
``store_rot_rd_entry`` two cycles after its read (``rot_store_rd_valid``, bank,
group) and stays there until the next read arrives. The rotation unit
therefore reads an entry only in the cycle after its group counter moves,
which is the cycle after a job start or after the RE that ends a group or a
symbol, and issues no RE in that cycle. An RE issued in cycle t finds its entry
in the register in cycles t+1 and t+2, when the multiplier takes the first
half of the steps and then the second half, and the first RE of a job issues
at the earliest in the second cycle after the job start. Groups beyond the
written count (``store_bank_count``) are not read, and their REs take the
zero entry, whose permutation maps every step k of the build to layer k.

The multiplier forms ``LAYERS_MAX / 2`` rows of eight complex products a
cycle: 16 complex multipliers in the default build and 32 in the 8-layer
build. Every build therefore takes one RE every 2 cycles for any layer
count, which in the 8-layer build is twice the rate that the lanes need at
K=16. The latency from issue to the result queue is the same in every build.

Each bank of the store is one single-port RAM of ``GROUPS_PER_BANK`` words of
``grp_entry_width(QAM1024, LAYERS_MAX, PRIOR_INPUT)`` bits. The store packs
only the fields of its build into the word, in the order of ``grp_entry_t``:
the rows of ``qh``, the diagonal, the off-diagonals, the permutation at
``perm_width(LAYERS_MAX)`` bits an entry, beta, rho, the noise scale and the
exponent, and ``ped_unit`` at the low end only with 1024-QAM or a-priori
input. The a-priori input build adds ``ped_down`` and ``prior_wm`` below
``ped_unit`` in every word (``front_store_prior`` and ``front_store_prior_l8``
report the width). The default build's word therefore has the layout of
release 1.0. Fields beyond the build read back as zero. Without 1024-QAM the
store also gives each descriptor with ``noise_exp`` and the top bit of every
modulation code at zero, and without the 8-layer option with the top bit of
``layers`` and the modulation of layers 4 to 7 at zero. Without the a-priori
input option it gives ``prior_en``, ``prior_rm`` and ``prior_rf`` of the
descriptor as zero.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Build
     - Word (bits)
     - Macros a bank at 1,024 groups
   * - Default, and without 256-QAM
     - 1,555
     - 28 (7 x 4 of 256 x 256)
   * - 1024-QAM
     - 1,559
     - 28 (7 x 4 of 256 x 256)
   * - 8 layers
     - 3,603
     - 60 (15 x 4 of 256 x 256)
   * - 8 layers with 1024-QAM
     - 3,607
     - 60 (15 x 4 of 256 x 256)
   * - A-priori input, with or without 1024-QAM
     - 1,576
     - 28 (7 x 4 of 256 x 256)
   * - A-priori input and 8 layers, with or without 1024-QAM
     - 3,624
     - 60 (15 x 4 of 256 x 256)

The multiplier saturates z to ``z_width(QAM1024, LAYERS_MAX)`` bits, which
is 22 in the default build, 23 with 1024-QAM or with 8 layers, and 24 with
both. The result queue holds that width, and only the output to the
dispatcher sign-extends z into the 24-bit fields of ``cplxz_t``.

The context waits in its queue at the size of the build and is widened to
``vctx_t`` at the output, with every field beyond the build at zero, so the
default build queues the bits of release 1.0. The fields of a layer are in
detection order: index j holds step N-1-j of a job of N layers. The
off-diagonals are in detection order as well, whatever ``LAYERS_MAX`` is.
``r_off[j(j-1)/2 + i]`` holds R(N-1-j, N-1-i) for i < j, so the real level
of detected layer j reads the j entries from ``j(j-1)/2`` on. The entry keeps
R(k, j) row by row at ``offdiag_index(k, j, LAYERS_MAX)``, and for each layer
count the rotation unit takes a fixed entry into each position of the
context.

The context carries the group's ``ped_unit`` and the 3-bit modulation code.
Without 1024-QAM the rotation unit forces ``ped_unit`` and the top modulation
bit to zero where it forms the context and again at the output of the
context queue, so the flops behind them drive nothing and synthesis removes
them. A 1024-QAM layer at detection index 0 never sets ``narrow``. The
rotation unit sets no PED coarsening. The lane derives it from the layer
count of the context.

Dispatch, lanes and reorder
---------------------------

``anp_dispatch`` offers each vector to lane 0, else lane 1. A lane raises
``lane_disp_ready`` when it can take a vector in this cycle, which is
``max(ceil(K/2), 2)`` cycles after the previous vector, K being the previous
vector's. A vector whose K is smaller than the K of the last vector sent to a
lane waits for ``lane_disp_empty`` of that lane. Each lane has a result FIFO
of ``result_depth(LAYERS_MAX)`` entries, ``RESULT_DEPTH`` = 64 in the 4-layer
builds and ``RESULT_DEPTH_L8`` = 256 in the 8-layer builds, so that at small
K enough vectors stay in flight for the block to issue one every
``max(2, ceil(K/2)/NUM_LANES)`` cycles. A vector is sent only with a free
credit. The lane number of each vector enters a lane-order queue of twice a
lane's entries (128, or 512 in the 8-layer builds), enough for both lanes,
and results leave in that order to the
packer as ``result_t`` and ``disp_pack_llr`` with valid and ready. A FIFO
entry holds only what the build can fill: the LLRs at ``LLR_W`` bits, no LLRs
or clip count in the hard-only build, and no slots ``8l+6`` and ``8l+7``
without 256-QAM. The dispatcher gives those slots to the packer as zero, and
it is the only unit that forces them. The LLR generator leaves them at zero
because its slot map never reaches them, and the packer passes them to
``m_out`` as it receives them.

``result_t`` holds 40 hard bits in every build. A build with 32 slots ties
bits 32 to 39 to zero at the output of the LLR generator, and the dispatcher
does not store them and gives them to the packer as zero. In the 1024-QAM
build ``llr_disp_llr`` and ``disp_pack_llr`` carry 40 LLRs, slot ``10l + b``
for bit b of layer l, and a FIFO entry keeps all 40 slots. No slot is reserved
there, because the build needs ``QAM256``. At 8-bit LLRs an entry is 377
bits against 305 in the default build, and with RAM macros the wrapper tiles
each lane's FIFO with six 64 x 64 register-file macros instead of five. The
lane choice, credits and lane order do not depend on the build.

In the 8-layer build a vector spends about 330 cycles in a lane and its LLR
generator at K=16, which is about 41 vector slots of 8 cycles. At K=1 to 8
the 16 levels keep a vector about 220 to 290 cycles from its sample to its
output beat, so a lane that takes a vector every 2 cycles has up to about 140
in flight and one that takes a vector every 4 cycles about 70, which the 256
entries of a lane cover; 64 entries would stop the lane for credits. An entry
keeps 64 slots (80 with 1024-QAM) and a 7-bit clip count, which makes 594 bits
at 8-bit LLRs (738 with 1024-QAM, 75 in the hard-only build). With RAM macros
the wrapper tiles each lane's FIFO with twenty 128 x 64 register-file macros,
two rows of ten (24 with 1024-QAM, 4 in the hard-only build). The entry sizes
and the depth come from ``LAYERS_MAX`` through generate, so the default build
keeps its 64 entries of 305 bits and its 6-bit clip count.

In the a-priori input build each lane also has a prior FIFO, a RAM wrapper of
as many words as the lane's result entries that holds the clipped codes of each vector sent to
the lane at ``LLR_W`` bits for each slot that the build fills. It is
written at dispatch and read once per vector by the lane's LLR generator. At
8-bit LLRs a word is 256 bits (320 with 1024-QAM, 512 and 640 in the 8-layer
builds), and with RAM macros the wrapper tiles it with four 64 x 64
register-file macros (five with 1024-QAM), and in the 8-layer builds, at 256
words, with 16 and 20 of 128 x 64. The result FIFO, the credits and the lane order are those of
the build without the option.

Search lane
-----------

``anp_search_lane`` holds one pair of ``anp_level_pe`` and
``anp_survivor_sorter`` for each level, eight in the default build and 16 in
the 8-layer build. A level takes 2 parents a cycle (``lvl_parent_t``) for
``ceil(K/2)`` cycles and gives the next level 2 survivors a cycle in list
order. The per-layer slice of the context (``lvl_ctx_t``) travels beside the
levels, and the LLR fields (``lctx_t``) travel to the lane's output with the
final list (``final_t``). K reaches each element with every beat and is not
part of the slice. The element emits a block of ``2 x CHILDREN`` candidates a
cycle, each parent's children sorted by key (in rank order in a prior job of
the a-priori input build), with the parent slot and child rank filled in.
Levels 0 and 1 have 8 children a parent, the others 4.

Each parent's children follow the Schnorr-Euchner order of the interface
specification. The select stage finds the nearest point from the threshold
compares. One function then maps each child rank to a point from the nearest
point, the side of ``w`` and the last point index of the layer's
constellation. The order alternates about the nearest point and goes on along the far side once
the near side reaches an edge. Ranks at or above ``min(cap, P)`` are invalid,
the cap being 8 at levels 0 and 1, 2 at level 2 when ``narrow`` is set and 4
otherwise.

The element takes 6 cycles, or 9 at the real levels from 2 on, where three
cancellation stages (``anp_level_cancel``) form the axis value from ``z`` and
the symbols already detected. The counts are the same in every build,
including the 1024-QAM build, except for the real levels of layers 4 to 7 in
the 8-layer build (see below) and the a-priori input build, whose element has
one more stage (see A-priori input build). Its own stages are listed below, P
being the number of grid points an axis (16 in the default build, 8 without
256-QAM and 32 with 1024-QAM).

.. list-table::
   :header-rows: 1
   :widths: 15 35 50

   * - Stage
     - Registers
     - Work
   * - Input
     - ``stage_parent``, ``stage_params``
     - Parents, control and the layer's context are taken
   * - Multiply
     - ``mul_w``, ``mul_rho_odd``, ``mul_minus_rho_odd``, ``mul_step_odd``
     - ``w = v0 * r``, and on a vector's first beat the odd multiples of
       ``rho`` and ``r`` and the negated multiples of ``rho``
   * - Grid
     - ``grid_above``, ``grid_error``, ``grid_bias``
     - ``w`` is compared with the 2P - 1 thresholds ``rho * t``, whose
       negative half comes from the negated multiples, and the error of every
       grid point is formed. On a first beat each odd magnitude m gets its
       bias ``beta * (S^2 - m^2)`` as one product
   * - Select
     - ``select_point``, ``select_error``, ``select_bias``
     - Nearest point, child order and the error of each child. With 1024-QAM
       the bias is scaled by the PED unit here
   * - Square
     - ``square_over``, ``square_halves``, ``square_cross``,
       ``square_base``
     - The error's square in three parts, and the parent PED placed above
       ``PED_SHIFT`` plus the bias. With 1024-QAM the three parts are scaled
       by the PED unit here
   * - Output
     - ``out_held``
     - Parts summed, one clamp at ``PED_MAX``, child entries formed

The square stage squares only the low 18 bits of the error, split into a
signed high and an unsigned low half of 9 bits each, and flags an error
outside that range, because its square of at least 2^34 saturates the PED on
its own. The high and low squares take disjoint bits, so the output stage adds
three words and clamps the sum once. The child PED is the same as that of a
full square with the increment and the sum clamped one after the other, for
every input.

The build without 256-QAM (``QAM256`` = 0) sizes the search for 64-QAM.
Symbols are odd values from -7 to 7 and take 4 bits an axis instead of 5.
The elements, the cancellation products and the sorters hold them at that
width, and the element and the lane sign-extend them to ``surv_t`` wherever an
entry leaves a unit, so the types between units are the same in every build.
The element's axis grid has 8 points instead of 16, with 15 thresholds and 8
errors a parent instead of 31 and 16, and its threshold, step and bias tables
hold the odd magnitudes 1 to 7. The sort key keeps its width, because 64-QAM
still fills the 8 child ranks of levels 0 and 1. A 256-QAM layer is refused at
commit in that build, and an element that meets one takes it as 64-QAM.
Synthesized on its own with the libraries and constraints of ``make synth``
(the parameter given to the synthesis tool by hand, because the target takes
none), a search lane without 256-QAM has 690,544 cells and 117,316 registers
against 752,184 and 125,415 in the default build.

In the 1024-QAM build (``QAM1024`` = 1) the element's grid has 32 points, with
63 thresholds and 32 errors a parent and the odd magnitudes 1 to 31 in its
threshold, step and bias tables. Symbols take 6 bits an axis. The residual,
and with it ``v0`` and ``u.im``, takes 23 bits (``u_width``), and the errors
and ``w`` are one bit wider than in the default build, at 24 and 40 bits. The
element keeps the 3-bit modulation code, and a smaller constellation uses the
middle of the grid, as it does in the default build. The wider grid decode
and picks stay inside the grid and select stages, so the element keeps its 6
and 9 cycles.

The caps do not change with the build. Every cap is at most 8, so a valid
1024-QAM parent always has exactly its cap of valid children, taken in the
same order from the nearest of its 32 points. ``narrow`` depends only on the
layer at detection index 0, and the rotation unit never sets it when that
layer is 1024-QAM.

The PED unit p of the vector (``lvl_ctx_t.ped_unit``) is applied as a left
shift by p of the bias in the select stage and of the three square parts in
the square stage, so the output stage adds and clamps at the same bits as in
the default build and has no variable shift. The scaled bias is held at 34
bits and clamped at 2^33, which saturates the PED on its own. An error outside
``18 - ceil(p/2)`` signed bits is flagged in the square stage, because its
scaled square is at least 2^33. Every other sum stays below 2^35, so the parts
are added modulo 2^36. The default build generates none of this logic. It
takes the package's wider fields at its own widths at the input, and its
stages, registers and results are those of release 1.0.

In the same build the sorters hold survivors at ``stored_surv_width``, with
6-bit symbols and a 23-bit ``u_im``, which makes an entry 96 bits wide instead
of 87. The cancellation takes 6-bit symbols into its products and saturates
the residual to 23 bits. The context record that travels beside the levels
holds ``z`` at 23 bits, the 3-bit modulation codes and the PED unit, which
every level receives in ``lvl_ctx_t.ped_unit``.

In the default build the record keeps the layout of release 1.0. The lane
takes the low 22 bits of each ``z`` and the low 2 bits of each modulation code
from ``vec_t``. The PED unit is placed at the top of the record, and the
default build cuts it off before the record and its FIFOs. Where a field
leaves the lane in a shared type, it is sign-extended (``z``, symbols,
``u_im``) or zero-filled (modulation, PED unit). The lane's checker
(``a_default_widths``) requires the same of every vector that the lane takes
in the default build.

Because no stage is added, the lane takes 155 cycles at K=16 from level 0 to
its output in the default and 1024-QAM builds, against a budget of 156
(``search_lane_s21`` and ``search_lane_q1024``). The a-priori input build
takes two cycles less (see A-priori input build). When the 1024-QAM lane was
added, ``make synth TOP=anp_search_lane SYNTH_BUILD=QAM1024=1`` gave it
978,687 cells and 150,331 registers with 35 ps to spare, and the default lane
then had 744,009 cells and 124,866 registers with 8 ps. The default lane's
figure moves between commits (see the known issues), and its release figure is
in the README.

8-layer lane
~~~~~~~~~~~~

With ``LAYERS_MAX`` = 8 the lane has 16 levels. Levels 2j and 2j+1 detect
layer j in detection order, so the top layer is always at levels 0 and 1. A
job of N layers uses levels 0 to 2N-1, and the levels from 2N on pass each
parent on as its own rank-0 child, with the timing of a used level. Every job
of the build therefore takes the 16-level latency. The caps are those of the
default build (8 at levels 0 and 1, 4 below, 2 at level 2 when ``narrow`` is
set).

The real level of layer j cancels j terms. Layers 1 to 3 keep the three
cancellation stages of the default build. Layers 4 to 7 sum up to 8 operands
an axis (``z`` and up to 7 products), which the cancellation does in four
stages, so their element takes 10 cycles:

.. list-table::
   :header-rows: 1
   :widths: 15 30 55

   * - Stage
     - Registers
     - Work
   * - Input
     - ``r_off_in``, ``z_in``
     - Off-diagonal entries and ``z`` of the vector
   * - Product
     - ``prod``
     - The four real products of each term
   * - Part
     - ``minus_re``, ``minus_im``
     - The negated real and imaginary part of each term
   * - Tree
     - ``tree_re``, ``tree_im``
     - Carry-save compressors reduce the operands to a sum and a carry row
   * - Final
     - ``cancel_pe_v0``, ``cancel_pe_u_im``
     - Sum and carry are added and saturated to the residual width

The parts are negated one stage early so that the tree only adds. The tree
works modulo 2^SUM_W (``z`` plus 4 bits), which holds every sum of 8 operands,
so the saturated residual is that of an exact sum.

The residual, ``v0`` and ``u_im`` take ``u_width(QAM1024, 8)`` bits and the
record holds ``z`` at ``z_width(QAM1024, 8)`` bits. Survivors carry the
symbols of 8 layers. The widths that change are listed below, for a build
with and without 1024-QAM (the build without 256-QAM has 4-bit symbols and
the 256-QAM widths otherwise).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Quantity
     - Default build
     - 8-layer build
     - 8-layer build with 1024-QAM
   * - Levels
     - 8
     - 16
     - 16
   * - z in the record, residual, ``v0``, ``u_im``
     - 22
     - 23
     - 24
   * - ``w = v0 * r``
     - 39
     - 40
     - 41
   * - Stored survivor
     - 87
     - 128
     - 145
   * - Permutation entry in the record
     - 2
     - 3
     - 3
   * - Layer count in the record
     - 3
     - 4
     - 4

A job of 5 to 8 layers takes a PED unit one bit coarser (``c`` = 1). The lane
derives ``c`` from the layer count of the record and gives it to every level
in ``lvl_ctx_t.coarse``, and the element carries it to the select, square and
output stages beside the PED unit p. The square stage places the parent PED
above bit ``PED_SHIFT + c``, and the output stage takes the PED from that bit,
which is a two-way select ahead of the clamp. An error outside
``18 - floor((p + 1 - c)/2)`` signed bits is flagged, because its scaled square
alone saturates the PED. With 1024-QAM the scaled bias is held at 35 bits and
clamped at 2^34, and the parts are added modulo 2^37. A job of 1 to 4 layers
has ``c`` = 0 and gets the PEDs of the default build.

The context FIFO at the boundary after level L holds the records of the
vectors inside level L when a vector enters every 2 cycles. That span is the
element latency plus 6 sorter cycles at K of 3 or 4, and the FIFO has
``span / 2 + 1`` entries, at least 8. The boundaries after the real levels of
layers 4 to 7 (levels 8, 10, 12 and 14) therefore have 9 entries and the others
8, and the lane never finds a FIFO full at a push (``a_context_room``).

The lane takes 315 cycles at K=16 from level 0 to its output, against a
budget of 324 (``search_lane_l8_s71``).

The default build generates none of this logic. Its record keeps the layout
of release 1.0, with a 3-bit layer count and 2-bit permutation entries, and
its FIFOs keep 8 entries.

Synthesized alone with the libraries and constraints of ``make synth``
(``make synth TOP=anp_search_lane SYNTH_BUILD=LAYERS_MAX=8``), the 8-layer
lane has 2,147,403 cells and 420,962 registers in 332,670 um2 and meets
2.5 ns with no time to spare by the layout estimate. Its latest path is the
product ``w = v0 * r`` of level 6 from the cancellation output, the path that
also limits the default lane. The default lane on the same RTL has 742,886
cells and 124,866 registers in 110,073 um2 with 13 ps to spare. The elements
alone meet the clock in both 8-layer builds, with 19 ps (level 6) and 22 ps
(level 14), and with 1024-QAM 54 ps (level 6), 39 ps (level 14) and 52 ps
(level 15).

Unit boundaries
---------------

Synthesis and the router keep the units listed in ``syn/pnr/hierarchy.txt``
as modules. The router leaves an input bit that no cell of its module reads
without a driver and cuts the net from the neighbouring output, and the
unit-by-unit netlist check refuses such a unit. The types between kept units
therefore carry only the fields that the receiving unit reads.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Boundary
     - Type
     - Fields
   * - Search lane to level element (``lane_pe_parent``)
     - ``lvl_parent_t``
     - Invalid bit, PED, symbols and ``u_im``. The parent slot and child
       rank stay in the lane, where the position of a parent gives its slot
   * - Search lane to LLR generator (``lane_llr_entry``)
     - ``final_t``
     - Invalid bit, PED and symbols
   * - Search lane to level element (``lane_pe_ctx``)
     - ``lvl_ctx_t``
     - The layer's slice of the vector context, without K
   * - Port to framing unit (``port_frame_last_group``, ``port_frame_slot``)
     - Fields of ``s_chan_tuser``
     - Last-group flag and slot number
   * - ``s_chan`` stage to ingest (``s_chan_noise``, ``s_chan_slot``)
     - Fields of ``s_chan_tuser``
     - Noise and slot number

Some inputs stay wider than what a given instance reads, because the port type
is shared by instances with different parameters or the width is fixed by the
package. Every such bit is listed with its reason in
``lint/unread_inputs.txt``, which the equivalence flow can also use.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Module
     - Port
     - Bits
     - Reason
   * - ``anp_level_pe``
     - ``lane_pe_ctx``
     - ``r_off`` (205:110)
     - Level 0 and the imaginary levels read none, the real levels 2, 4 and
       6 read the entries of the 1, 2 and 3 layers detected before them
   * - ``anp_level_pe``
     - ``lane_pe_ctx``
     - ``z`` (45:0)
     - Read by the real levels only
   * - ``anp_level_pe``
     - ``lane_pe_ctx``
     - Top bit of each ``z`` half (45, 22) and of ``modulation`` (225),
       ``ped_unit`` (49:46)
     - Used only in a build with 1024-QAM
   * - ``anp_level_pe``
     - ``lane_pe_parent``
     - Top bit of each symbol and of ``u_im`` of both parents
     - Used only in a build with 1024-QAM, whose symbols take 6 bits and
       ``u_im`` 23 bits
   * - ``anp_search_lane``
     - ``disp_lane_vec``
     - Top bit of each ``z`` half and of each layer's ``modulation``,
       ``ped_unit`` (13:10)
     - Used only in a build with 1024-QAM
   * - ``anp_llr_gen``
     - ``lane_llr_entry``
     - Top bit of each symbol of both entries
     - Used only in a build with 1024-QAM
   * - ``anp_dispatch``, ``anp_out_pack``
     - ``llr_disp_res``, ``disp_pack_res``
     - ``hard`` bits 39:32 of each result
     - Filled only in a build with 1024-QAM, which has 40 label bits
   * - ``anp_qr_step``
     - ``prev_step_res``
     - 1847:0
     - Step s reads the results of steps 0 to s - 1 only, the rest arrive as
       zero on the chain that every step shares
   * - ``anp_qr_step``
     - ``prev_step_ctx``
     - ``nu`` and ``bias`` (279:0)
     - Step 0 forms the norms and bias terms itself, and the scaling sends
       them as zero
   * - ``anp_survivor_sorter``
     - ``pe_sort_block``
     - 1391:1218 and 695:522
     - Children of rank 6 and 7 of each parent at levels 0 and 1 with
       ``KMAX`` = 4 (``top_small``), which cannot reach the first 4 entries
       of a merged block
   * - ``anp_matrix_store``
     - ``qr_store_group``, ``rot_store_rd_group``
     - 9:6
     - Group bits above the bank depth in a build with 64 groups a bank
       (``top_small``), which stay zero because a job of more groups than a
       bank holds is refused at commit
   * - ``anp_matrix_store``
     - ``qr_store_entry``
     - ``ped_unit`` (3:0)
     - Stored only in a build with 1024-QAM or the a-priori input
   * - ``anp_matrix_store``
     - ``ingest_store_desc``
     - ``noise_exp`` (19:16)
     - Kept only in a build with 1024-QAM
   * - ``anp_matrix_store``
     - ``ingest_store_desc``
     - ``prior_en``, ``prior_rm`` and ``prior_rf`` (111:98)
     - Kept only in the a-priori input build
   * - ``anp_matrix_store``
     - ``ingest_store_desc``
     - Modulation of layers 4 to 7 (89:78)
     - Kept only in the 8-layer build

``make lint`` runs ``lint/unread_inputs.py``, which elaborates the top in the
default build, with ``QAM1024=1`` (build ``q1024`` of the list), with
``PRIOR_INPUT=1`` (build ``prior``) and with the parameters of
``top_small``, keeps the units of the layout as modules, removes logic that
drives nothing, and fails on an input bit of a kept unit that no
logic of the unit reads and that has no row in the list, and on a row that no
longer matches such a bit. ``make lint-unread-full`` also runs the optimizer
on each unit, which finds bits that only constant or never-selected logic
reads (the rows for ``prev_step_ctx``, ``pe_sort_block`` and
``ingest_store_desc``), and takes about 20 minutes for the default build.
``make lint-unread-l8`` runs the quick check on the 8-layer build and the
8-layer 1024-QAM build (``l8`` and ``q1024_l8`` of the list), which
``make lint`` leaves out because of their elaboration time, and
``make lint-unread-l8-full`` adds the optimizer pass.

LLR generator and packer
------------------------

``anp_llr_gen`` takes the final list 2 entries a cycle (``final_t``) with
``lctx_t`` and gives one ``result_t`` per vector, with its LLRs of ``LLR_W``
bits beside it on ``llr_disp_llr``, 32 of them or 40 in the 1024-QAM build.
The first entry of the list gives the ML labels. ``anp_llr_soft`` compares
the labels of each entry with them and keeps, for each label bit, the
magnitude of the first valid entry whose bit differs. It takes three stages:
the label differences, PED differences and scale ``M * F`` are registered,
then the products ``delta * M * F`` are formed, and then they are shifted by
``E + 3`` before the rounding and the clip. Without 256-QAM the labels have 6
bits a layer. ``anp_out_pack`` turns each result into an ``m_out`` beat and
pushes the job's statistics to the register file at each job's last RE.

In a soft-output build a result leaves the generator 5 cycles after the last
pair of its list. The a-priori input build adds a stage after the slot
mapping, which takes the prior codes off, so its results leave after 6 cycles
(see A-priori input build). The checker requires both counts
(``a_result_follows`` in ``back_llr_gen`` and ``back_llr_gen_prior``).

In the 1024-QAM build the generator reads symbols at 6 bits and modulation
codes at 3 bits, and labels every axis with 5 Gray bits, 10 a layer and 40 a
vector. For a 1024-QAM axis value with magnitude m, ``a0`` is the sign and
``a1`` is ``m > 16``. The low four bits of m, negated when ``a1`` is 0, give
``|m - 16|``, and ``a2`` to ``a4`` follow from it by the folds at 8, 4 and 2
that 256-QAM uses. The slot map places bit b of layer l in slot ``10l + b``
in either bit order. The soft path keeps its stages and widths, and only its
label count grows from 32 to 40. The PED unit does not reach the generator,
because the noise-scale exponent E in the context already holds it and stays
in 1 to 49, so the product and the shift are those of the default build. The
clip count of a result is at most 40 and keeps its 6 bits.

The packer of the 1024-QAM build places LLR s at ``tdata[s*LLR_W +: LLR_W]``
and hard bit s at ``tdata[40*LLR_W + s]`` for the 40 slots, which makes
``m_out_tdata`` 360 bits wide at 8-bit LLRs (40 bits in the hard-only build,
hard bit s at ``tdata[s]``). ``tuser`` and ``tlast`` are unchanged, and the
clipped flag and STAT_CLIP count over the 40 LLRs of an RE.

In the 8-layer build the generator labels up to 8 layers, 64 bits a vector or
80 with 1024-QAM, and reads each permutation entry at 3 bits and the layer
count at 4. The soft path keeps its three stages and only its label count
grows. The exponent of the noise scale is ``E - c`` there and can be 0, which
still leaves the rounding bit because the shift is ``E + 3``. A list of one
valid entry leaves every bit without a counter-hypothesis, so the clip count
of a result reaches 64 (80) and is 7 bits wide. The packer places the 64 (80)
slots as in the 1024-QAM build, with hard bit s at ``tdata[64*LLR_W + s]``
(``tdata[80*LLR_W + s]``), which makes ``m_out_tdata`` 576 bits wide at
8-bit LLRs (720 with 1024-QAM). The clip count rides beside the beat in the
output register, and the per-job clip total has 27 bits, enough for the
largest job of 8 layers, while the saturated-PED total keeps 24.
``pack_regs_stat_clip`` has 27 bits in every build, and its top three bits
are zero in a build with 4 layers.

A-priori input build
--------------------

With ``PRIOR_INPUT`` = 1 the block takes a-priori LLR codes on ``s_prior``,
adds a penalty to the search metric for each detected bit that disagrees with
its prior, and takes the prior off again in the LLR generator, so that the LLR
slots of a prior job carry extrinsic LLRs. The rotation unit takes the codes
of an RE together with its samples, clips them and turns them into a sign and
a penalty for every label bit in detection order. The penalty is formed with
the prior weight that the QR unit computes for each group, beside a PED unit
that can be negative. The levels add the penalties in their PED add. The
codes themselves travel with the vector to the dispatcher and wait in a FIFO
of their lane until its LLR generator needs them.

Apart from the register fields, which are decoded in every build, every piece
of this hardware is generated under ``if (PRIOR_INPUT)``. The unit ports that
carry priors exist in every build, and a build without the option drives them
with zero and reads none of them. In the a-priori input build a job with
PRIOR_EN = 0 takes the same logic with zero priors, a prior weight of zero and
the PED unit of its build, and the element and the LLR generator then reduce
to the arithmetic of the build without the option.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Signal or field
     - From, to
     - Content
   * - ``cfg_t`` ``prior_en``, ``prior_rm``, ``prior_rf``
     - Register file, through the bank descriptor to the QR and rotation units
     - PRIOR_EN, and rm and f of LLR_SCALE, set at commit
   * - ``grp_entry_t`` ``prior_wm``, ``ped_down``, ``ped_unit``
     - QR unit, through the store to the rotation unit
     - Prior weight ``Wm`` and the signed PED unit of the group
   * - ``s_prior_*``, ``rot_prior_enable``
     - ``s_prior`` stage, rotation unit
     - Codes of one RE with their handshake, and the stage enable
   * - ``rot_regs_prior_err``
     - Rotation unit, register file
     - One pulse per PRIOR_FRAME event
   * - ``rot_disp_prior``, ``disp_lane_prior`` (``dprior_t``)
     - Rotation unit, dispatcher, lanes
     - Sign and penalty of each label bit in detection order
   * - ``rot_disp_code`` (``pcode_t``)
     - Rotation unit, dispatcher
     - Clipped codes in ``m_out`` slot order
   * - ``vctx_t`` ``prior_en``, ``ped_down``
     - Rotation unit, dispatcher, lanes
     - PRIOR_EN of the job and the down shift of the group
   * - ``lvl_ctx_t`` ``prior``, ``prior_en``, ``ped_down``
     - Search lane, level element
     - Priors of both axes of the level's layer
   * - ``lctx_t`` ``prior_en``
     - Search lane, LLR generator
     - PRIOR_EN of the vector
   * - ``disp_llr_code``, ``llr_disp_code_pop``
     - Dispatcher, LLR generator
     - Prior FIFO word of the lane and its read

The PED unit p of a group of a prior job lies in -16 to 15. It is carried as
two unsigned fields, ``ped_unit`` (0 to 15, a left shift as in the 1024-QAM
build) and ``ped_down`` (0 to 16, a right shift), of which at most one is
nonzero. The PED increment is therefore
``delta >> (17 + c + ped_down - ped_unit)``. A group of a job without priors
has ``ped_down`` and ``prior_wm`` at zero and the ``ped_unit`` of its build.

Prior stream
~~~~~~~~~~~~

The rotation unit looks at the beat at the ``s_prior`` stage output only while
ENABLE is set and a prior job is open whose priors have not been cut. It
compares the beat's slot number with the open job's in the order used on the
sample side, and each beat falls into one of the cases below.
``s_prior_tready`` toward the stage is high for a dropped beat and for a
matching beat whose RE issues in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Case
     - Beat
     - Action
   * - Drop
     - Slot number held with the drop flag, while the flag is set
     - Leaves the stage. The flag clears with a beat that carries ``tlast``
       or with a beat of another slot number, which is then handled as below
   * - Older
     - Older than the open job
     - Leaves the stage, PRIOR_FRAME
   * - Newer
     - Newer than the open job
     - The job's priors are cut, PRIOR_FRAME. The beat stays in the stage
   * - Match
     - The open job's slot number
     - Leaves with the RE that issues in the cycle

The rotation unit holds its ready toward the ``s_samp`` stage low in a prior
job until a matching beat waits at the prior stage output, so an RE of the job
issues only with a beat on each stream. A pad RE of a prior job waits while
the prior beat is a drop, older or newer beat. Two more events come with an
RE. A matching beat with ``tlast`` on an RE that does not end the job cuts the
job's priors, and an end of the job (by count, by ``tlast`` or by the pad RE)
without a matching beat that carries ``tlast`` sets the drop flag with the
job's slot number. The cut flag clears at the next job start. No RE or pad RE
issues before the beat's own case is settled, so at most one of the four
events falls in a cycle (``a_prior_events_onehot``). They are collected in one
register, which gives ``rot_regs_prior_err`` one cycle after the event.

In the cycle in which an RE issues, each code of the beat is clipped to
-LLR_CLIP to LLR_CLIP and set to zero outside the job's layers and outside the
2B bits of its layer's modulation. An RE that takes no beat has zero codes,
which is every RE of a job without priors, every pad RE and every RE after the
priors are cut. The codes enter the first pipeline stage with the RE and then
a queue of ``FIFO_DEPTH`` entries, together with PRIOR_EN of the job and
``ped_down`` of the group's entry. This queue, the mapper's queue of the same
depth and the context and result queues pop together.

An RE of a prior job whose group lies beyond the bank's written count still
takes its ``s_prior`` beat, but its codes are set to zero and its PRIOR_EN is
cleared at issue. The search lane, the dispatcher's prior FIFO and the LLR
generator therefore treat the vector as one without priors. A pad RE at such a
position keeps the PRIOR_EN of its job. The checker follows each RE from issue
to the output to hold both rules (``a_zero_group_no_prior``,
``a_written_group_prior``, ``a_pad_prior_flag``).

Prior mapper
~~~~~~~~~~~~

``anp_prior_map`` sits beside the rotation multiplier and uses its two phases.
In the first phase, the cycle after the issue, it gathers the codes of
detection indices 0 to ``LAYERS_MAX/2 - 1`` and registers them with the
group's ``prior_wm``. In the second phase it gathers the other half while the
penalties of the first half are formed. For detection index j it takes the
codes of input layer ``perm[j]`` and, for label bit n of each axis, the slot
that BIT_ORDER gives. Indices at or above the layer count and bits at or above
the layer's B are zero. Each code becomes a sign and a magnitude of
``LLR_W - 1`` bits, and the penalty ``(|L| * Wm + 16) >> 5`` is kept at 14 bits
(at most 16,252). The signs and penalties of the RE are ready three cycles
after the issue, well before the multiplier's result, and wait in their queue,
so the mapper adds no cycle to the rotation unit.

A phase forms ``LAYERS_MAX/2 x 2 x AXIS_BITS`` products of ``LLR_W - 1`` by 12
bits, AXIS_BITS being 4, or 5 with 1024-QAM. That is 16 products in the
default size, 20 with 1024-QAM, 32 in the 8-layer build and 40 in the 8-layer
build with 1024-QAM.

The vector leaves with ``rot_disp_prior`` and ``rot_disp_code``, whose codes
are sign-extended to 8 bits, and its context carries PRIOR_EN, ``ped_down``
and the group's ``ped_unit``, also in a build without 1024-QAM. As in the
default build, the first vector leaves 9 cycles after its sample and the unit
takes one RE every 2 cycles with both streams at full rate
(``front_rotate_prior_rate``, against ``front_rotate_rate``).

Prior weight in the QR unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The QR unit forms the prior weight, the signed PED unit and the noise-scale
exponent of every group in a short pipeline beside the scaling. It reads the
job's fields from the descriptor at beat 0 and needs the group's exponent g
only at the handoff to the first column step.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Cycle
     - Registers
     - Work
   * - Beat 0
     - ``group_prior_q``, ``group_noise_q``, ``group_rm_q``, ``group_rf_q``,
       ``group_noise_exp_q``, ``group_coarse_q``
     - PRIOR_EN, rm, f, NE and c of the job, and the group's noise
   * - Next cycle
     - ``terms_q``
     - ``X = n' * rm`` on 24 bits with ``n' = max(n, 1)``, and the sums
       ``NE + c + f + 10`` and ``41 - 2s - NE - c``, s taken from
       ``bitlen(n')``
   * - Last beat
     - ``closed_q``
     - ``3 - bitlen(X) + NE + c + f + 10`` and ``5 - (NE + c + f + 10)``,
       held until the handoff
   * - Handoff
     - ``unit_q``
     - p clamped to -16 to 15, ``h = k + p + 5`` and
       ``E = max(0, 41 + 2g - 2s - NE + p - c)``, from the exponent that the
       scaling hands on
   * - Handoff + 1
     - Prior FIFO
     - ``Wm`` from X shifted by h, rounded when h is negative and saturated to
       12 bits, pushed with p split into ``ped_unit`` and ``ped_down``

The scaling hands a group to the first column step before the next group's
last beat (``a_handoff_before_next_end``), so one register holds the terms of
the last beat. The fields then wait in a FIFO of 8 entries, which the group's
entry write pops. At full rate 6 groups lie between the two with 4 layers and
7 with 8 layers. The entry of a prior group takes ``ns_exp`` = E, ``ped_unit``,
``ped_down`` and ``prior_wm`` from the FIFO, and its ``ns_mant`` is 0xFFFE,
the mantissa of ``RSQRT(1)``, when the noise is zero. Every other group keeps
the entry of its build. The scaling, the column steps and the noise rows use
the noise n unchanged, so the interval stays 32 cycles (64 with 8 layers) and
the entry is written 230 cycles after beat 0 (519 with 8 layers), as in the
build without the option (``qr_prior``, ``qr_prior_l8``).

Penalties in the level element
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The element takes the priors of its axis (``lvl_ctx_t.prior[0]`` at a real
level, ``prior[1]`` at an imaginary one), PRIOR_EN and ``ped_down`` on a
vector's first beat and carries them beside its parameters. On the first beat
in the grid stage it builds the penalty table, one entry per grid point, each
the sum of the penalties of the label bits whose Gray label disagrees with the
prior's sign, saturated at 0xFFFF. The table is registered with the select
stage. The element adds one stage and takes 7 cycles at levels 0 and 1 and at
the imaginary levels, 10 at the real levels from 2 on and 11 at the real
levels of layers 4 to 7 in the 8-layer build (``search_pe_l0_prior``,
``search_pe_l2_prior``, ``search_pe_l8_prior_l8`` and the other element tests
of the prior builds, which require that latency).

.. list-table::
   :header-rows: 1
   :widths: 15 35 50

   * - Stage
     - Registers
     - Work
   * - Input
     - ``stage_parent``, ``stage_params``, ``stage_prior``
     - Parents, control, the layer's context and the axis's priors are taken
   * - Multiply
     - As in the default build, with ``mul_prior``
     - ``w = v0 * r`` and the odd multiples
   * - Grid
     - As in the default build, with ``grid_prior``
     - Threshold compares, errors and biases
   * - Select
     - ``select_point``, ``select_error``, ``select_bias``,
       ``select_table``, ``select_down``
     - Nearest point, child order and errors, and the penalty table. The
       bias is not scaled by the PED unit
   * - Square
     - ``square_halves``, ``square_cross``, ``square_bias``,
       ``square_base``, ``square_over``
     - The whole error squared in a signed high and an unsigned low half, and
       the parent PED plus the child's table entry placed at bit
       ``17 + c + d - p``
   * - Sum
     - ``sum_low``, ``sum_carry``, ``sum_high``, ``sum_over``,
       ``sum_shift``
     - Parts, bias and placed PED added in a low and a high half, the low
       half's 2-bit carry kept apart
   * - Output
     - ``out_held``
     - Carry added to the high half, sum shifted right by
       ``17 + c + d - p``, one clamp at ``PED_MAX``, the narrow rule, child
       entries formed

The PED unit enters only through the shift, which lies in 2 to 33 (34 in the
8-layer build). The error is squared in full, so no error range is flagged,
and the over flag is set only when the parent PED plus the table entry reaches
0xFFFF. The output takes 16 bits from the shifted sum, so the child PED is

``min(0xFFFF, PED_parent + T[s] + (delta >> (17 + c + d - p)))``

for every input. The sum is 51 bits (52 in the 8-layer builds), which holds
every exact total. Its low 25 bits (26 in the 8-layer builds) and its high
26 bits are added apart in the sum stage, which halves the carry chain of
that stage, and the output stage adds the carry of the low half to the high
half. The sum is modular, so the result is that of one addition.

The children keep the Schnorr-Euchner order of their ranks, so a parent's
children need not come in PED order in a prior job. With ``narrow`` set, level
2 of a prior job enumerates ``min(4, P)`` children. At the output each of them
counts the siblings that come first by (invalid, PED, rank) and is kept when
fewer than 2 do, and the others are marked invalid. Levels other than 2 have
no keep logic.

Search lane and rank sort
~~~~~~~~~~~~~~~~~~~~~~~~~

In the a-priori input build each layer's part of the lane's context record
holds the signs and penalties of both axes after the layer's core fields, at
the build's label bits an axis (4, or 3 without 256-QAM and 5 with 1024-QAM).
That is ``2 x AXIS_BITS x 15`` bits a layer, 120 in the default size. They
leave the record with the core after the layer's imaginary level, as the other
fields of the layer do. PRIOR_EN and ``ped_down`` sit at the top of the
record, and the record keeps ``ped_unit`` also in a build without 1024-QAM.
Each level passes its layer's priors, PRIOR_EN and ``ped_down`` to its element
in ``lvl_ctx_t``, and the lane gives PRIOR_EN to the LLR generator in
``lctx_t``. The lane's checker requires priors only in prior jobs and only at
the label bits of their own layers.

The penalties leave a parent's children out of PED order, so the survivor
sorter of this build replaces its Batcher merge by ``anp_rank_sort``, which
sorts the whole block of ``2 x CHILDREN`` entries in two stages. The first
compares every pair of entries on the key, a tie going to the lower position,
and registers the rank of each entry, the number of entries ahead of it. The
second selects for each output position the entry of that rank. The ranks form
a permutation, so the selection is an OR of the entries whose rank matches
(``a_rank_unique``, ``a_output_sorted`` and ``a_output_permutation``). The
merge takes 3 stages for a block of 8 and 4 for a block of 16, so the sorter
is one cycle shorter from level 2 on and two cycles shorter at levels 0 and 1.
With the element's added stage a level takes one cycle less at levels 0 and 1
and the same time at the others.

At K=16 the lane takes 153 cycles from level 0 to its output against a budget
of 164 (``search_lane_prior_s121``), and 313 cycles in the 8-layer build
against 324 (``search_lane_prior_l8``). The context FIFOs keep the depths of
the build without the option.

Prior FIFOs and extrinsic LLRs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The dispatcher writes the codes of each vector into the prior FIFO of the lane
that takes it, in the cycle of the dispatch, keeping only the build's slots.
The LLR generator reads the FIFO (``llr_disp_code_pop``) in the cycle in which
its soft path finishes a list, and the word arrives in the next cycle with
the extrinsic stage. The lanes keep order, so the FIFO needs no tags. The
credits bound it to the depth of the result FIFO, and a vector reaches its
LLR generator long after its dispatch, so a read never meets its own write.
The dispatcher's checker follows each word from dispatch to read
(``a_code_order``, ``a_code_no_overflow``, ``a_code_no_underflow``).

In this build the soft path keeps the scaled PED difference of each bit,
``(delta * M * F) >> E``, at 12 bits with four fraction bits and saturates it
instead of rounding and clipping it. It flags a counter-hypothesis at PED
0xFFFF of a prior vector, which then counts as missing. The stage after the
slot mapping registers the values, the hard bits, the missing flags, the clip
and PRIOR_EN, and takes the codes from the FIFO. For each used slot it forms
``v = value - 16 * sg * L`` on 14 bits, sg being +1 for a hard bit of 0 and -1
otherwise and L taken as zero in a vector without priors, rounds ``(|v| + 8)
>> 4`` and clips the result to LLR_CLIP. The LLR has the sign of sg, inverted
when v is negative, and a missing counter-hypothesis gives ``sg * LLR_CLIP``.
The clip count is formed again over the extrinsic LLRs. A saturated value of
4095 still exceeds the largest clip after the largest prior is taken off (4095
- 16 x 127 = 2063, which rounds to 129), so the saturation never changes an
LLR. Rounding at four fraction bits gives the same result as the default
build's rounding at one, so a vector without priors gets the LLRs of the build
without the option.

Widths per build
----------------

The table lists the main widths that differ between the builds, at 8-bit
LLRs where the LLR width enters. The element's errors, thresholds, steps and
biases grow with the residual and the grid as set out under Search lane. The
a-priori input option keeps the widths of the build that it extends, except
that it carries the PED unit and ``ped_down`` in every build and widens the
group entry word (see Rotation and store).

.. list-table::
   :header-rows: 1
   :widths: 28 30 14 14 14

   * - Quantity
     - Held in
     - Without 256-QAM
     - Default
     - 1024-QAM
   * - Modulation code
     - Rotation context, lane record, element, LLR generator
     - 2
     - 2
     - 3
   * - Noise exponent
     - Pending and active sets, descriptor
     - none
     - none
     - 4
   * - Group entry word
     - Matrix store
     - 1,555
     - 1,555
     - 1,559
   * - PED unit
     - Group entry, vector context, lane record, element
     - none
     - none
     - 4
   * - z
     - Rotation multiplier and result queue, lane record
     - 22
     - 22
     - 23
   * - Residual u, ``v0``, ``u_im``
     - Cancellation, element, survivors
     - 22
     - 22
     - 23
   * - ``w = v0 * r``
     - Element
     - 39
     - 39
     - 40
   * - Symbol, per axis
     - Cancellation, element, sorters
     - 4
     - 5
     - 6
   * - Grid points (thresholds)
     - Element
     - 8 (15)
     - 16 (31)
     - 32 (63)
   * - Stored survivor
     - Sorters
     - 79
     - 87
     - 96
   * - Label bits a layer
     - LLR generator
     - 6
     - 8
     - 10
   * - LLR and hard-bit slots
     - LLR generator, dispatcher, packer
     - 32, 24 filled
     - 32
     - 40
   * - Result FIFO entry
     - Dispatcher
     - 233
     - 305
     - 377
   * - ``m_out_tdata``
     - Packer
     - 288
     - 288
     - 360
