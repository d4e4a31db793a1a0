Arnprior-MIMO interface specification
=====================================

Arnprior-MIMO detects 1 to 4 spatial layers (1 to 8 in the 8-layer build) over
1 to 8 receive antennas with a breadth-first K-best search over the real-valued tree and emits max-log LLRs and
hard decisions. Channel matrices arrive on ``s_chan``, one 8x4 group matrix (8x8 in the 8-layer build) at a
time, and are turned into a sorted MMSE QR decomposition that is stored per
group. Samples arrive on ``s_samp``, one resource element (RE) a beat, are
rotated by the stored Q^H of their group and searched. One output beat per RE
leaves on ``m_out`` in input order. Software configures the block over APB. The
whole block runs on one clock.

This page fixes everything seen at the ports and registers, including every
fixed-point step, so that a bit-exact model can be written from it. The
reference paper on a configurable K-best MIMO detector architecture (Section IV)
describes the level processing elements and the sorter structure that this
design follows.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Description
   * - ``clk``
     - in
     - Clock, 400 MHz in the reference flow
   * - ``rst_n``
     - in
     - Asynchronous active-low reset, released synchronously inside the block
   * - ``paddr[11:0]``, ``psel``, ``penable``, ``pwrite``, ``pwdata[31:0]``, ``pstrb[3:0]``
     - in
     - APB4 requester signals. ``pprot`` is not used
   * - ``prdata[31:0]``, ``pready``, ``pslverr``
     - out
     - APB4 completer signals
   * - ``s_chan_tdata[31:0]``, ``s_chan_tuser[24:0]``, ``s_chan_tlast``, ``s_chan_tvalid``
     - in
     - Channel stream, one complex channel entry a beat
   * - ``s_chan_tready``
     - out
     - Channel stream ready
   * - ``s_samp_tdata[255:0]``, ``s_samp_tuser[7:0]``, ``s_samp_tlast``, ``s_samp_tvalid``
     - in
     - Sample stream, one RE with all 8 antennas a beat
   * - ``s_samp_tready``
     - out
     - Sample stream ready
   * - ``s_prior_tdata[PRIOR_DATA_W-1:0]``, ``s_prior_tuser[7:0]``, ``s_prior_tlast``, ``s_prior_tvalid``
     - in
     - Prior stream, the a-priori LLRs of one RE a beat (see A-priori input build). Not read in a build without ``PRIOR_INPUT``
   * - ``s_prior_tready``
     - out
     - Prior stream ready, low in a build without ``PRIOR_INPUT``
   * - ``m_out_tdata[OUT_DATA_W-1:0]``, ``m_out_tuser[15:0]``, ``m_out_tlast``, ``m_out_tvalid``
     - out
     - Result stream, one beat per RE
   * - ``m_out_tready``
     - in
     - Result stream ready
   * - ``irq``
     - out
     - Level interrupt, the OR of the enabled sticky status bits

All three streams follow AXI4-Stream rules: a beat transfers in a cycle with
``tvalid`` and ``tready`` both high, and ``m_out`` holds its data stable while
``tvalid`` is high and ``tready`` is low. ``OUT_DATA_W`` is ``B*LLR_W + B``
in soft-output builds and ``B`` in the hard-only build, with ``B`` = 32 label
bits, or 40 in a build with ``QAM1024`` (64 and 80 in the 8-layer build).
``PRIOR_DATA_W`` is ``B*LLR_W``. The ``s_prior`` ports exist in every build,
and a build without ``PRIOR_INPUT`` ignores their inputs, so its integration
ties ``s_prior_tvalid`` low.

Input stages
~~~~~~~~~~~~

Each input stream enters through an input stage, a small queue whose
``tready`` is driven by a flop. No input port has a combinational path to
``s_chan_tready``, ``s_samp_tready`` or ``s_prior_tready``, and none depends on the beat
offered. A beat that the port accepts waits in the stage until the channel
ingest or the rotation unit takes it. A job starts, takes its configuration and
its job id in the cycle in which the port accepts its first ``s_chan`` beat,
as set out under Jobs and configuration. Every other rule on this page that
concerns an accepted beat (slot numbers, framing errors and the pairing of
samples with banks) applies in the cycle in which the beat leaves the stage.

``tready`` is high in cycle t+1 exactly when the port's conditions held in
cycle t, the stage has room after the transfers of cycle t and, on ``s_samp``
and ``s_prior``, the port accepted no beat in cycle t. The
conditions are taken from registers and from the beat at the stage output, so
no ``tready`` depends on an input port.

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Port
     - Depth
     - Conditions in cycle t
   * - ``s_chan``
     - 2 beats
     - ENABLE and CONFIGURED are 1 and the ingest is not padding a group
   * - ``s_samp``
     - 1 beat
     - ENABLE is 1, a job is open on the sample side after the transfers of
       cycle t or the bank that is next after them is READY in cycle t, and
       the rotation unit's output queue of 6 vectors has room for two more,
       counting a vector issued in cycle t-1. In a one-lane build, when the
       next beat taken belongs to a job with K above 12 (the job open after
       cycle t, or else the job of the bank next after it), at most one
       vector may be queued, counting a vector issued in cycle t-1
   * - ``s_samp``, a-priori input build
     - 2 beats
     - The conditions above, where the vectors counted against the queue are
       those queued, a vector issued in cycle t-1, and a beat left waiting at
       the stage output after cycle t. In a cycle in which a beat leaves
       the stage with a second one behind it, the conditions do not hold. A
       beat waiting at the stage output after cycle t allows one behind it
       only when its job is open or starts in cycle t and the beat has the
       job's slot number. When that beat ends the job (last RE by count or
       ``tlast``, or the only RE of a job that starts in cycle t), the job
       counts as closed and the bank next after it must be READY
   * - ``s_prior``
     - 2 beats
     - ``PRIOR_INPUT`` is 1 and ENABLE is 1

The ``s_chan`` stage passes one beat a cycle. The ``s_samp`` and ``s_prior``
stages take at most one beat every 2 cycles, which is the rate of the rotation
unit. A beat waits in the stage for longer than one cycle only while its unit
cannot take it. On ``s_chan`` this happens to beats taken behind a group or job
that ends early (``tlast`` before the group's last beat or a slot change) while
the pad beats are sent, and to the first beats of a new job, at most two,
which wait until the next bank is FREE. The full stage then holds
``s_chan``. Beats that the framing rules drop leave the stage at one a cycle
whatever the bank states.
On ``s_samp`` a beat waits while the rotation unit starts a job, discards a
bank or closes a job with a pad RE, and in a prior job until its ``s_prior``
beat is there. The first sample of a job leaves the stage
at the earliest in the second cycle after the cycle in which it starts the
job, because the rotation unit reads the job's first group entry in between.
The RE that ends a job by count or by ``tlast`` lowers ``s_samp_tready`` in
the next cycle unless the next bank is READY, so the first sample of a job
whose channel is still in the QR unit waits at the source. A sample that ends
a job by its slot number waits in the stage while the pad RE is issued. It was
accepted as a sample of the open job, so if its own bank is not READY it waits
in the stage for its channel, and no sample is accepted behind it meanwhile.

Because ``tready`` follows its conditions one cycle late, a port can accept
one more beat in the cycle after a condition fails, and none after that. When
an access that clears ENABLE completes in cycle t, ENABLE reads 0 from cycle
t+1, each port accepts at most one beat in cycle t+1, and every ``tready``
signal is low from cycle t+2 until ENABLE is set again. Beats held in the
stages wait there until ENABLE is set. ``s_chan_tready`` rises at the earliest
in the second cycle after the access that sets the last of ENABLE and
CONFIGURED completes.

Combinational paths
~~~~~~~~~~~~~~~~~~~

Only the APB completer outputs depend combinationally on input ports. The
register file completes every transfer in its access phase with zero wait
states, so these outputs are decoded from the access in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 34 36

   * - Output
     - Inputs it depends on in the same cycle
     - Reason
   * - ``pready``
     - ``psel``, ``penable``
     - Zero-wait-state completion
   * - ``pslverr``
     - ``psel``, ``penable``, ``paddr``
     - Address decode of the access
   * - ``prdata``
     - ``psel``, ``penable``, ``pwrite``, ``paddr``
     - Read multiplexer of the access
   * - ``s_chan_tready``, ``s_samp_tready``, ``s_prior_tready``, ``m_out_*``, ``irq``
     - none
     - Driven from flops, or from gates on flops only (``irq``, ``m_out_tlast``, ``m_out_tuser``)

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Effect
   * - ``NUM_LANES``
     - 2
     - 1, 2
     - Search lanes
   * - ``SOFT_OUTPUT``
     - 1
     - 0, 1
     - 0 removes the LLR datapath and the LLR field of ``m_out``
   * - ``QAM256``
     - 1
     - 0, 1
     - 0 refuses 256-QAM at commit, sizes the search for 64-QAM and leaves slots ``8l+6`` and ``8l+7`` of ``m_out`` at zero
   * - ``QAM1024``
     - 0
     - 0, 1
     - 1 adds 1024-QAM per layer (see 1024-QAM build). Needs ``QAM256`` = 1; elaboration stops with a message otherwise
   * - ``PRIOR_INPUT``
     - 0
     - 0, 1
     - 1 adds the a-priori LLR input ``s_prior`` and extrinsic output (see A-priori input build). Needs ``SOFT_OUTPUT`` = 1; elaboration stops with a message otherwise
   * - ``LAYERS_MAX``
     - 4
     - 4, 8
     - 8 allows jobs of up to 8 layers (see 8-layer build)
   * - ``KMAX``
     - 32
     - 2 to 32, a power of two
     - Largest K
   * - ``LLR_W``
     - 8
     - 4 to 8
     - LLR width on ``m_out``
   * - ``GROUPS_PER_BANK``
     - 1024
     - a power of two up to 65536
     - Groups a job can hold. Reduced only for layout at reduced size

Stream formats
--------------

Complex values on the input streams carry I in the low half and Q in the high
half of each 32-bit field, as signed 16-bit values with 15 fractional bits
(full scale 1.0).

``s_chan``
~~~~~~~~~~

A group is 32 beats in layer-major order (64 in the 8-layer build). Beat ``b``
holds the channel entry H[a][l] from layer ``l = b / 8`` to antenna
``a = b % 8``. ``tlast`` marks beat 31 (63).

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - channel entry
     - ``tdata[31:0]``
     - I in ``[15:0]``, Q in ``[31:16]``
   * - noise variance
     - ``tuser[15:0]``
     - Unsigned, the group's noise variance per complex sample in units of 2^-20 of full scale squared. Taken from the group's first beat
   * - last group
     - ``tuser[16]``
     - Set on the job's last group. Taken from the group's first beat
   * - slot number
     - ``tuser[24:17]``
     - Slot number of the job. Checked on every beat

``s_samp``
~~~~~~~~~~

One beat carries one RE. Antenna ``a`` is in ``tdata[32a+31:32a]`` with I in
the low half. REs come symbol by symbol, each symbol in subcarrier order.
``tuser[7:0]`` carries the slot number of the job that the RE belongs to, and
``tlast`` marks the job's last RE.

The source must give consecutive jobs different slot numbers, normally
incrementing modulo 256 per slot, and must send a job's samples with the same
slot number as its channel. The block pairs samples with matrices by slot
number, as described under Framing and slot numbers.

``m_out``
~~~~~~~~~

One beat per RE, in input order, including the pad REs described under Framing
and slot numbers.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - LLR slot ``s``
     - ``tdata[s*LLR_W +: LLR_W]``, ``s`` = 0 to 31
     - Signed LLR of bit ``b`` of layer ``l``, ``s = 8l + b``. Soft-output builds only
   * - hard bit ``s``
     - ``tdata[32*LLR_W + s]`` (``tdata[s]`` in the hard-only build)
     - Hard decision of bit ``b`` of layer ``l``, ``s = 8l + b``
   * - job id
     - ``tuser[7:0]``
     - Job id assigned at job start
   * - saturated PED
     - ``tuser[8]``
     - The RE's final list held a valid entry with PED 0xFFFF
   * - clipped
     - ``tuser[9]``
     - At least one LLR of the RE was clipped (soft-output builds)
   * - pad
     - ``tuser[10]``
     - Pad RE that closes a job cut short by a slot change
   * - reserved
     - ``tuser[15:11]``
     - Zero

``tlast`` marks each job's last RE. Layers are in their input order (the
layer index of the channel stream). Slots of unused layers and of bits beyond a
layer's modulation are zero. In a build without 256-QAM, ``m_out`` keeps the
width given above, and the LLR slots and hard bits ``8l+6`` and ``8l+7`` of
every layer are reserved and always zero (``ANP_OUT_SLOTS_RESERVED_NO_QAM256``
in the register header). A pad RE carries zero in every LLR and hard bit
and in its saturated-PED and clipped flags. In the hard-only build the clipped
flag and STAT_CLIP are always zero. While ``m_out_tvalid`` is low,
``m_out_tlast`` and ``m_out_tuser`` are zero, also in the first cycles after
reset. ``m_out_tdata`` is undefined then.

Registers
---------

The register file is a 32-bit APB4 completer with zero wait states. An access
to an address not listed completes with ``pslverr`` high, reads zero and writes
nothing. Writes honour ``pstrb`` per byte. Writes to read-only registers are
ignored without an error. ``pready`` is low while the block is in reset and in
the first cycle after the internal reset is released, so no transfer completes
then. A transfer that is still requested when ``pready`` rises completes then
and acts as an access made in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 64

   * - Offset
     - Name
     - Access
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x414E5001
   * - 0x004
     - ``BUILD``
     - RO
     - ``[1:0]`` NUM_LANES, ``[2]`` SOFT_OUTPUT, ``[3]`` QAM256, ``[7:4]`` LLR_W, ``[15:8]`` KMAX, ``[31:16]`` GROUPS_PER_BANK (0 means 65536)
   * - 0x008
     - ``CTRL``
     - RW
     - ``[0]`` ENABLE (reset 0). ``[1]`` COMMIT, write 1 to commit the shadow set, reads 0
   * - 0x00C
     - ``STATUS``
     - RO
     - ``[0]`` ARMED, ``[1]`` CONFIGURED, ``[3:2]`` bank 0 state, ``[5:4]`` bank 1 state, ``[6]`` STATS_VALID
   * - 0x010
     - ``IRQ_STATUS``
     - RW1C
     - Sticky status bits, see below. Reset 0
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - Enable per status bit. Reset 0
   * - 0x018
     - ``COMMIT_ERR``
     - RO
     - Reasons of the last refused commit, see below. Reset 0
   * - 0x01C
     - ``JOB_INFO``
     - RO
     - ``[7:0]`` job id of the last job started, ``[8]`` a job has started since reset, ``[23:16]`` its slot number
   * - 0x020
     - ``CFG0``
     - RW
     - Shadow. ``[3:0]`` LAYERS, ``[7:4]`` ANTENNAS, ``[9:8]`` MOD0, ``[11:10]`` MOD1, ``[13:12]`` MOD2, ``[15:14]`` MOD3, ``[21:16]`` K, ``[27:24]`` GROUP_SIZE, ``[28]`` BIT_ORDER
   * - 0x024
     - ``CFG1``
     - RW
     - Shadow. ``[11:0]`` SUBCARRIERS, ``[23:16]`` SYMBOLS
   * - 0x028
     - ``CFG2``
     - RW
     - Shadow. ``[7:0]`` LLR_SCALE, ``[14:8]`` LLR_CLIP
   * - 0x02C
     - ``CFG3``
     - RW
     - Shadow. ``[7:0]`` Q1024, bit n selects 1024-QAM for layer n. ``[11:8]`` NOISE_EXP, ``[12]`` PRIOR_EN
   * - 0x030
     - ``BUILD1``
     - RO
     - ``[0]`` QAM1024, ``[1]`` LAYERS8 (LAYERS_MAX is 8), ``[2]`` PRIOR_INPUT. Other bits read zero
   * - 0x034
     - ``CFG4``
     - RW
     - Shadow. ``[1:0]`` MOD4, ``[3:2]`` MOD5, ``[5:4]`` MOD6, ``[7:6]`` MOD7
   * - 0x040
     - ``STAT_JOB``
     - RO
     - Statistics FIFO head. ``[7:0]`` job id, ``[8]`` head valid
   * - 0x044
     - ``STAT_CLIP``
     - RO
     - Head entry's count of clipped LLRs, 24 bits, saturating
   * - 0x048
     - ``STAT_SAT``
     - RO
     - Head entry's count of REs with a saturated PED, 24 bits, saturating
   * - 0x04C
     - ``STAT_POP``
     - WO
     - Any write pops the head entry. A pop of an empty FIFO does nothing. Reads 0

Shadow fields reset to zero. Bits not named in the table are not stored and
read zero. CFG0 bit 3, CFG3 bits 4 to 7 and 12, CFG4, IRQ_ENABLE bit 7 and
COMMIT_ERR bit 10 are stored and decoded in every build. Release 1.0 did not
store them, so a release 1.0 part reads them as zero. In a build without
PRIOR_INPUT, IRQ_STATUS bit 7 never sets, so IRQ_ENABLE bit 7 has no effect
on ``irq``. An address with ``paddr[1:0]`` not zero is unmapped. A write to
CTRL sets ENABLE from bit 0 in the same write that commits, so software keeps
bit 0 at its intended value when it sets COMMIT. STAT_JOB, STAT_CLIP and STAT_SAT read zero while the statistics
FIFO is empty, and a write to STAT_POP pops whatever its byte strobes. MODn is 0 for QPSK, 1 for 16-QAM, 2 for 64-QAM
and 3 for 256-QAM, for layer n. When Q1024 bit n is set, layer n is 1024-QAM
and MODn is not read, except by the 256-QAM check of a build without QAM256,
which reads MODn as release 1.0 did. LLR_SCALE is unsigned with 4 fractional bits.
BIT_ORDER selects the bit order within a layer (see LLR generation).
PRIOR_EN makes the job read priors on ``s_prior`` (see A-priori input build).
It is stored and decoded in every build. The commit that copies the shadow set
also keeps, with the pending set, the factor 16/LLR_SCALE from a constant
table, so a job that starts in the next cycle takes it.

.. list-table:: IRQ_STATUS, IRQ_ENABLE and COMMIT_ERR bits
   :header-rows: 1

   * - Bit
     - IRQ_STATUS name
     - Set when
     - COMMIT_ERR reason
   * - 0
     - ``CFG_TAKEN``
     - An armed pending set became a job's configuration
     - K is 0 or above KMAX
   * - 1
     - ``JOB_DONE``
     - A job's last RE left ``m_out`` and its statistics entry was offered to the FIFO
     - LAYERS is 0 or above LAYERS_MAX, or ANTENNAS is 0 or above 8
   * - 2
     - ``COMMIT_ERR``
     - A commit was refused
     - LAYERS above ANTENNAS
   * - 3
     - ``CHAN_FRAME``
     - A framing error on ``s_chan``
     - 256-QAM on a used layer in a build without QAM256
   * - 4
     - ``SAMP_FRAME``
     - A framing error on ``s_samp``
     - GROUP_SIZE is 0 or above 12
   * - 5
     - ``STATS_OVF``
     - A statistics entry was dropped because the FIFO was full
     - SUBCARRIERS or SYMBOLS is 0
   * - 6
     - ``JOB_SKIPPED``
     - A filled bank was discarded without samples (slot mismatch)
     - SUBCARRIERS above GROUP_SIZE x GROUPS_PER_BANK
   * - 7
     - ``PRIOR_FRAME``
     - A framing error on ``s_prior``
     - LLR_CLIP is 0 or above 2^(LLR_W-1)-1 (soft-output builds only)
   * - 8
     - none
     - none
     - Q1024 set for a used layer in a build without QAM1024
   * - 9
     - none
     - none
     - NOISE_EXP not zero in a build without QAM1024
   * - 10
     - none
     - none
     - PRIOR_EN set in a build without PRIOR_INPUT, or with LLR_SCALE 0

``irq`` is high when any bit is set in both IRQ_STATUS and IRQ_ENABLE. It
follows a write to either register from the cycle after the access completes. Writing
one to an IRQ_STATUS bit clears it unless the same bit is set in that cycle,
in which case it stays set. COMMIT_ERR holds every reason found at the last
refused commit and is overwritten by the next refused commit. A refused commit
sets the ``COMMIT_ERR`` bit and the reasons at the clock edge that completes
its write, as every register write takes effect. A job's statistics entry
enters the FIFO, and ``JOB_DONE`` is set, at the clock edge after the one that
transfers the job's last ``m_out`` beat, so ``irq`` and a read that completes
at the following edge show them.

Jobs and configuration
----------------------

A job is one slot: ``SUBCARRIERS x SYMBOLS`` REs, whose channel comes in
``G = ceil(SUBCARRIERS / GROUP_SIZE)`` groups. Group ``n`` covers subcarriers
``n*GROUP_SIZE`` to ``(n+1)*GROUP_SIZE - 1`` in every symbol of the job. The
block counts groups and REs with counters and never divides.

Configuration passes through three sets of registers.

* The shadow set (CFG0 to CFG4) is written freely by software.
* The pending set is written only by an accepted commit, which copies the
  shadow set into it and arms it.
* The active set is the configuration of the most recent job start.

A write of one to ``CTRL.COMMIT`` checks the shadow set. If any reason in the
COMMIT_ERR table holds, the commit is refused: ``IRQ_STATUS.COMMIT_ERR`` is set,
COMMIT_ERR records the reasons, and the pending set and its arm are left as
they were. Otherwise the shadow set is copied into the pending set, ARMED is
set, and CONFIGURED is set. MOD fields of unused layers (index at or above
LAYERS) are not checked. The group limit is checked as ``SUBCARRIERS <=
GROUP_SIZE * GROUPS_PER_BANK``. A later shadow write never changes a pending
or active set.

A job starts in the cycle in which the ``s_chan`` port accepts its first
beat. The framing rules of Framing and slot numbers are applied to the beats
in the order the port accepts them to find that beat: a beat accepted while
no job is open that does not carry the slot number of the job that closed
last, or a beat whose slot number differs from the open job's. In the cycle
of acceptance, if ARMED is set, the pending set becomes the active set, ARMED
is cleared and ``CFG_TAKEN`` is set. Otherwise the job reuses the active set.
The job gets the next job id (0 for the first job after reset, then
incrementing modulo 256). ARMED, ``CFG_TAKEN`` and JOB_INFO show the start
from the cycle after the handshake, so a read that completes after the beat
was accepted sees it even while the beat waits in the stage. A commit that
completes in the cycle of the handshake or later arms the following job.

The job's configuration and job id wait with its beat and are written with
the slot number into the descriptor of the bank that the job fills when the
beat leaves the stage, which is later when the job waits for a FREE bank.
Nothing after the channel ingest reads a configuration register. Every later
unit takes the job's settings from the bank descriptor or from the vector
context.

The input stages hold ``s_chan`` while ENABLE or CONFIGURED is 0 (after reset
until the first accepted commit) and while the stage is full, which it is
when the first two beats of a new job wait for a FREE bank. They hold
``s_samp`` while ENABLE is 0 and while no job is open and the next bank is not
READY, as set out under Input stages. Clearing ENABLE
stops both inputs at a beat boundary. The ingest and the rotation unit finish
the work they have taken, and beats held in the input stages wait until ENABLE
is set again.

Matrix store and bank ownership
-------------------------------

The matrix store has two banks of GROUPS_PER_BANK group entries. Jobs use them
alternately, starting with bank 0 after reset.

.. list-table::
   :header-rows: 1

   * - State
     - Owner
     - Left when
   * - FREE
     - none
     - The ingest starts a job in it (FILL)
   * - FILL
     - ingest and QR unit
     - The QR unit has written the job's last group (READY)
   * - READY
     - none
     - The rotation unit starts the job (READ), or discards it (FREE)
   * - READ
     - rotation unit
     - The job's last RE has left the rotation unit (FREE)

A bank counts the groups written to it. A job is detected only after all its
groups are in the bank, so jobs with fewer than 8 REs a group are limited by
the QR unit's rate of one group every 32 cycles (16 REs and 64 cycles in the
8-layer build).

When the first beats of the next job wait in the full ``s_chan`` stage for a
bank, the bank stays FREE for exactly one cycle. In that cycle STATUS shows it
FREE and the first beat leaves the stage. STATUS shows FILL from the next
cycle, in which ``s_chan_tready`` rises.

Framing and slot numbers
------------------------

On ``s_chan``, groups are framed by beat count and ``tlast``, and jobs by
group count, the last-group flag and the slot number. These rules are applied
to the beats in the order the port accepts them, and their outcome for a beat
(a framing error, a dropped beat, padding or the close of a job) takes effect
when the beat reaches the output of the input stage. The rotation unit frames
jobs on ``s_samp`` by RE count, ``tlast`` and the slot number, and sees a beat
as it leaves its input stage. Every framing error sets a sticky status bit and
the stream realigns without software action.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Behaviour
   * - Refused commit
     - ``COMMIT_ERR`` set. Pending set and arm unchanged
   * - ``s_chan`` tlast before beat 31 (63 in the 8-layer build)
     - ``CHAN_FRAME``. The group ends at that beat and its missing entries are zero
   * - ``s_chan`` beat 31 (63) without tlast
     - ``CHAN_FRAME``. The group is complete. Later beats up to and including the next tlast are dropped
   * - ``s_chan`` last-group flag before group G-1
     - ``CHAN_FRAME``. The job closes with the groups received. Its later groups read as zero
   * - ``s_chan`` group G-1 without the last-group flag
     - ``CHAN_FRAME``. The job closes at group G-1
   * - ``s_chan`` beat with the slot number of the job that closed last, no job open
     - ``CHAN_FRAME``. The beat is dropped
   * - ``s_chan`` beat whose slot number differs from the open job's
     - ``CHAN_FRAME``. The open group ends as if tlast had come (missing entries zero) and the open job closes as if the last-group flag had come. The beat starts a new job as beat 0 of group 0. This also ends a drop after beat 31 (63) without tlast
   * - ``s_samp`` beat, no job open, slot number older than the READY bank's
     - ``SAMP_FRAME``. The beat is dropped
   * - ``s_samp`` beat, no job open, slot number newer than the READY bank's
     - ``JOB_SKIPPED``. The bank is freed without output. The beat is then compared with the next READY bank
   * - ``s_samp`` tlast before the job's last RE by count
     - ``SAMP_FRAME``. The job ends at that RE, which carries tlast on ``m_out``
   * - ``s_samp`` job's last RE by count without tlast
     - ``SAMP_FRAME``. The job ends at that RE, which carries tlast on ``m_out``
   * - ``s_samp`` beat whose slot number differs from the open job's
     - ``SAMP_FRAME``. The job ends with one pad RE, which carries tlast, the job id, the pad flag and zero data. The beat is then handled as a beat with no job open
   * - Group beyond the bank's written count
     - No error. The RE is rotated with the zero entry (all fields zero, permutation k to k). In a prior job the RE is detected as an RE without priors (see A-priori input build)
   * - Zero or rank-deficient channel, zero noise
     - No error. Zero rows of R give equal PEDs and the sort key decides ties
   * - PED saturation
     - Counted per job in STAT_SAT and flagged per RE
   * - Statistics FIFO full at a job's end
     - The new entry is dropped and ``STATS_OVF`` is set. ``JOB_DONE`` is still set
   * - Unmapped APB address
     - ``pslverr``, reads return zero, writes do nothing

Slot numbers compare modulo 256. A slot number ``s`` is older than ``t`` when
``(t - s) mod 256`` is 1 to 127 and newer when ``(s - t) mod 256`` is 1 to
128. After a job has closed on the sample side, its later beats are therefore
older than the next bank and are dropped. A job with no group received has no
bank and takes no job id. A job whose bank is discarded leaves no output beat,
no statistics entry and no ``JOB_DONE``.

A job that the ingest closes early still occupies its bank with the groups
received. The sample side still expects ``SUBCARRIERS x SYMBOLS`` REs for it.

Reset
-----

``rst_n`` resets every control register, flushes every job and vector,
returns both banks to FREE, the shadow, pending and active sets to zero and
CONFIGURED and ARMED to 0, and empties the statistics FIFO. ``rst_n`` acts at
once and passes through two synchronizing flops, so the internal reset is
released at the second rising edge of ``clk`` after ``rst_n`` rises, and
``pready`` can first be high after the third. Reset empties the input stages.
``s_chan_tready``, ``s_samp_tready`` and ``s_prior_tready`` are low from the
assertion of ``rst_n`` until ENABLE is set, and ``m_out_tvalid`` is low until
the first result.
After reset, the first beat accepted on each input is taken as the first beat
of a group on ``s_chan`` and of a job on ``s_samp``, and ``tlast`` realigns a
stream that resumes in mid-packet. The first job after reset gets job id 0 and
uses bank 0. Samples left over from before the reset carry older slot numbers
than the first bank filled after it and are dropped by the slot rule.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - Commit and job start
     - The job start takes the pending set as it was before the commit. The commit is checked and, if accepted, arms the following job
   * - Commit and a shadow write
     - Cannot meet, because APB carries one transfer at a time. A commit checks the shadow set as written by earlier transfers
   * - IRQ_STATUS bit set by hardware and cleared by a write of one
     - The bit stays set
   * - Statistics push and pop
     - The pop removes the old head and the push enters the new entry, so the count is unchanged. A push into a full FIFO in the cycle of a pop is accepted and does not set ``STATS_OVF``. At an empty FIFO the pop does nothing and the new entry becomes the head
   * - A new job's first beat leaving the ``s_chan`` stage and the rotation unit freeing its bank
     - The ingest sees the bank FREE one cycle after the rotation unit frees it
   * - QR write and rotation read of the store
     - Cannot meet on one bank. FILL and READ never overlap on a bank

Arithmetic
----------

Notation
~~~~~~~~

All values are integers. ``x >> k`` is an arithmetic right shift (floor).
``rnd(x, k) = (x + 2^(k-1)) >> k`` for k of at least 1. ``sat_n(x)`` clamps x
to the signed n-bit range and ``usat_n(x)`` to ``[0, 2^n - 1]``. Complex
products are formed exactly and each real part is rounded once after its two
products are summed. ``bitlen(x)`` is the position of the leading one plus
one (0 for x = 0). A complex conjugate is ``conj()``.

.. list-table:: Formats
   :header-rows: 1

   * - Quantity
     - Width
     - LSB
     - Notes
   * - Sample y, channel H
     - signed 16 + 16
     - 2^-15
     - Full scale 1.0
   * - Noise variance
     - unsigned 16
     - 2^-20
     - Per complex sample
   * - Scaled channel A24
     - signed 24 + 24
     - 2^-23
     - Before normalization
   * - Working matrix a
     - signed 18 + 18
     - 2^-17
     - After normalization, 12 rows
   * - Column norm
     - unsigned 39
     - 2^-34
     -
   * - Q^H entry
     - signed 16 + 16
     - 2^-14
     - Normalized units
   * - R entry
     - signed 16 + 16, diagonal unsigned 15
     - 2^-15
     - Normalized units
   * - beta, rho
     - unsigned 30
     - 2^-30
     - Per layer
   * - Exponent g
     - signed 5
     - 1
     - -4 to 13
   * - Noise scale
     - mantissa unsigned 16, exponent unsigned 6
     - 2^-E
     -
   * - Rotated observation z, residual u
     - signed 22 + 22
     - 2^-15
     -
   * - Symbol
     - signed 5 per axis
     - 1
     - Odd values -15 to 15
   * - PED
     - unsigned 16
     - 2^-13 of the normalized metric
     - Saturates at 0xFFFF
   * - LLR
     - signed LLR_W
     - LLR_SCALE/16 per natural unit
     - Clipped to LLR_CLIP

Constellations
~~~~~~~~~~~~~~

Every layer's symbols are taken on the odd-integer grid. Modulation with
``2b`` bits has ``P = 2^b`` points per real axis, ``-S`` to ``S`` in steps of
2 with ``S = P - 1``, and mean energy ``E`` of 2, 10, 42 and 170 for QPSK,
16-QAM, 64-QAM and 256-QAM. The normalization constants are
``c = round(2^16 / sqrt(E))``: 46341, 20724, 10112 and 5026.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

``RSQRT(x)`` for an integer x of at least 1 returns ``(y, s)`` with
``1/sqrt(x)`` approximately ``y * 2^(s-32)``.

1. s is the integer (possibly negative) with ``2^32 <= x * 4^s < 2^34``.
   ``m = x * 4^s`` for s of at least 0, else ``m = x >> (-2s)``.
2. ``y = SEED[m >> 28]`` where ``SEED[i] = round(2^16 / sqrt((i + 0.5) / 16))``
   for i from 16 to 63.
3. ``mm = m >> 17``.
4. Two Newton steps, each: ``t = (y*y) >> 16``, ``w = (mm*t) >> 15``,
   ``d = max(0, 3*2^16 - w)``, ``y = (y*d) >> 17``.

``ISQRT(x)`` is the exact integer square root, rounded down.

QR unit
~~~~~~~

The QR unit works on one group with the job's layers N, antennas M and
modulation per layer, read from the bank descriptor named by the group's tag.

Scaling. For layer ``l < N`` with normalization constant ``c_l``:

* antenna rows ``a < M``: ``A24[a][l] = rnd(H[a][l] * c_l, 8)``, I and Q
  separately. Rows ``a`` from M to 7 are zero.
* noise rows: ``sigma = ISQRT(noise * 2^26)``, and
  ``A24[8+l][l] = rnd(sigma * c_l, 16)`` as a real value. Every other entry of
  rows 8 to 11 is zero.

Columns ``l >= N`` are not used.

Exponent. ``T = A24 >> 8`` per real component. ``P_l`` is the sum of ``T^2``
over the 24 real components of column l, and ``P`` the largest ``P_l``. The
exponent is:

* ``g = floor((28 - bitlen(P)) / 2)`` (rounded toward minus infinity) for
  ``P > 0``;
* ``g = 13`` for ``P = 0`` with some entry of A24 not zero, a weak matrix
  whose every real component is in 0 to 255;
* ``g = 0`` for a matrix that is zero in A24.

g is in -4 to 13. A weak matrix takes the largest exponent, so its working
matrix is ``A24 << 7`` exactly and a non-null ``A_n`` gives a non-null R.

Working matrix. ``a[i][l] = sat_18(A24[i][l] << (g-6))`` when g is at least 6,
else ``sat_18(rnd(A24[i][l], 6-g))``, for rows 0 to 11, I and Q separately.
Column norms ``nu_l`` are the sums of the 24 squared components. The bias
terms are ``b_l = (a[8+l][l].re)^2 >> 4``, taken from the working matrix
before the column steps.

Column steps. For step ``k`` from 0 to N-1, with the set of remaining columns:

1. Pivot ``p`` is the remaining column with the smallest ``nu``, the smallest
   layer index on a tie. ``perm[k] = p``.
2. ``n`` is the exact sum of the 24 squared components of column p.
3. If ``n < 2^10`` the column is null: row k of R is zero, ``q[i] = 0``, and
   the remaining columns and norms are unchanged.
4. Otherwise ``(y, s) = RSQRT(n)`` and
   ``q[i] = sat_16(rnd(a[i][p] * y, 18 - s))`` per component. For n of at
   least 2^10, s is at most 11.
5. ``R[k][k] = usat_15(rnd(sum_i(q.re*a.re + q.im*a.im), 16))`` over column p.
   For every other remaining column l,
   ``r_kl = sat_16(rnd(sum_i(conj(q[i]) * a[i][l]), 16))``.
6. Projection: ``a[i][l] = sat_18(a[i][l] - rnd(q[i] * r_kl, 12))`` and
   ``nu_l = max(0, nu_l - ((r_kl.re^2 + r_kl.im^2) << 4))``.
7. Bias: ``beta[k] = min(b_p, R[k][k]^2)`` and
   ``rho[k] = R[k][k]^2 - beta[k]``.

``R[k][j]`` for ``j > k`` is ``r_k,perm[j]``. Steps at or above N give zero
rows and ``perm[k] = k``.

Noise scale. For noise 0 the mantissa is 0xFFFF and the exponent 0. Otherwise
``(y, s) = RSQRT(noise)``, mantissa ``usat_16((y*y) >> 16)`` and exponent
``E = 41 + 2g - 2s``, which is in 1 to 49.

Accuracy bound. The independent floating-point check requires, per group,
``max|A_n - Q R|`` below 2^-9 of the largest Euclidean column norm of ``A_n``
and every diagonal entry of R real and non-negative. ``A_n`` is ``A24 * 2^g``
(the scaled and rounded input with its noise rows, normalized) in the layer
order of perm, and Q holds all 12 rows of q.

Group entry
~~~~~~~~~~~

The store holds per group: ``qh[k][a]``, the entry ``q[a]`` of step k for
steps 0 to 3 and antennas 0 to 7 (not conjugated), the R diagonal, the six off-diagonal R entries (``(0,1)``, ``(0,2)``,
``(0,3)``, ``(1,2)``, ``(1,3)``, ``(2,3)`` in step order), perm, beta and rho
per step, the noise scale and g. A group that was never written reads as the
zero entry.

Rotation
~~~~~~~~

For each RE, the group index comes from counters over subcarriers. With
antennas ``a < M`` (samples of other antennas are ignored) and ``k < N``,

``z[k] = sat_22(rnd(sum_a(conj(qh[k][a]) * y[a]), 14 - g))``

and ``z[k] = 0`` for ``k >= N``.

The search uses detection order ``j = 0`` to ``N-1``, where detection index j
is step ``k = N-1-j``. The vector context holds, per detection index, the
diagonal ``d[j] = R[k][k]``, the off-diagonals ``R[N-1-j][N-1-j']`` for
``j' < j``, ``beta``, ``rho``, the modulation of layer ``perm[k]`` and
``perm[k]``, together with K, N, the LLR scale, clip and bit order, the noise
scale, the job id, a last-of-job flag, the pad flag and the narrow flag.
``narrow`` is set when N is 2 and K is at least twice the number of complex
points (4, 16, 64 or 256) of the constellation at detection index 0.

Search
~~~~~~

Levels 0 to 7 form the tree. Level ``2j`` is the real axis and level ``2j+1``
the imaginary axis of detection index j. Levels ``2N`` to 7 pass their list on
unchanged.

The list entering level 0 holds one valid parent (PED 0, all symbols 0). Every
list has K positions, and positions without a candidate are invalid. A parent
carries its PED, its partial symbol vector ``x[0..3]`` and the imaginary
residual. Its parent slot is its position in the list.

For each valid parent at level ``2j``, the residual is
``u = z[N-1-j] - sum_{j'<j}(R[N-1-j][N-1-j'] * x[j'])``, computed exactly and
saturated to 22 bits per component. The axis value is ``v0 = u.re`` and
``u.im`` is carried by each child. At level ``2j+1`` the axis value is the
carried ``u.im``. With ``r = d[j]``, ``beta``, ``rho``, P and S of the layer's
constellation:

1. ``w = v0 * r``.
2. Nearest point: ``s0 = -S + 2 * count(t)`` over even t from ``-(S-1)`` to
   ``S-1`` with ``w > rho * t``.
3. Side: ``up = (w > rho * s0)``.
4. Order: ``s0``, then alternately one step further up and one further down
   (up first when ``up``, else down first), each step 2 apart, skipping points
   outside ``[-S, S]``.
5. The first ``C = min(cap, P)`` points are the children of ranks 0 to C-1.
   ``cap`` is 8 at levels 0 and 1, 2 at level 2 when ``narrow`` is set, and 4
   otherwise. Ranks from C up to the element's width (8 at levels 0 and 1, 4
   below) are invalid.
6. For a valid child s: ``e = v0 - r*s``,
   ``delta = e^2 + beta * (S^2 - s^2)``,
   ``PED = min(0xFFFF, PED_parent + min(0xFFFF, delta >> 17))``.

A child of an invalid parent is invalid. An invalid child has PED 0xFFFF.
Because ``rho`` is never negative, the children of a parent come in
non-decreasing PED.

Sort key. Candidates are ordered by ``(invalid, PED, parent slot, child
rank)``, ascending, with invalid last. Each level keeps the K first
candidates of its children in key order as the next list. The survivors of
level 7 form the final list, which is sorted by key.

LLR generation
~~~~~~~~~~~~~~

The first entry of the final list is the ML candidate. Each used layer l is
detection index j with ``perm[N-1-j] = l``. Each axis value ``s`` of its
symbol ``x[j]`` gives ``b = log2(P)`` label bits by the Gray labeling of 3GPP
TS 38.211, clause 5.1: ``a0 = 1`` when ``s < 0``, then with ``m = |s|``, for
n from 1 to b-1, ``a_n = (m > 2^(b-n))`` and ``m = |m - 2^(b-n)|``. With
BIT_ORDER 0 the layer's bits are ``I.a0, Q.a0, I.a1, Q.a1, ...`` (the clause's
interleaved order). With BIT_ORDER 1 they are ``I.a0 ... I.a(b-1)`` followed
by ``Q.a0 ... Q.a(b-1)``.

Hard bits are the ML candidate's bits. For each bit the counter-hypothesis is
the first valid entry of the final list whose bit differs. With
``delta = PED_counter - PED_ML``, mantissa M, exponent E and scale F,

``mag = (delta * M * F + 2^(E+3)) >> (E+4)``.

The LLR magnitude is ``min(mag, LLR_CLIP)``, and the LLR is clipped when
``mag > LLR_CLIP``. Without a counter-hypothesis the magnitude is LLR_CLIP and
the LLR counts as clipped. The sign is positive when the hard bit is 0.

1024-QAM build
~~~~~~~~~~~~~~

A build with ``QAM1024`` = 1 follows every rule above with the changes listed
here. A build with ``QAM1024`` = 0 follows the rules above exactly, and its
ports, registers and results are those of release 1.0, except for a weak
matrix (QR unit, Exponent), which release 1.0 gave exponent 0 and a null Q
and R. CFG3 and BUILD1 exist in every build.

.. list-table:: Differences of the 1024-QAM build
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Rule in the build with ``QAM1024`` = 1
   * - Layer modulation
     - Layer n is 1024-QAM when CFG3 bit n is set, else MODn selects as before
   * - Constellation
     - 1024-QAM has ``P`` = 32 points per real axis, ``S`` = 31, ``E`` = 682
       and ``c`` = 2510. Every layer's symbols lie on the odd-integer grid, as
       for the smaller constellations
   * - Noise variance
     - The ``s_chan`` noise value is in units of ``2^-(20+NE)``, where ``NE``
       is the job's NOISE_EXP. QR scaling uses
       ``sigma = ISQRT(noise * 2^(26-NE))``
   * - Column steps
     - With ``d_l = sum_i(conj(q[i]) * a[i][l])`` for a remaining column l,
       ``r_kl = sat_16(rnd(d_l, 16))`` is stored as before, and the
       projection takes ``t_kl = sat_18(rnd(d_l, 14))``, which has two more
       fraction bits, in its place:
       ``a[i][l] = sat_18(a[i][l] - rnd(q[i] * t_kl, 14))`` and
       ``nu_l = max(0, nu_l - (t_kl.re^2 + t_kl.im^2))``. ``t_kl`` is zero
       for a null column
   * - PED unit
     - Per group, ``p = 0`` for noise 0, else
       ``p = min(15, max(0, 11 + NE - bitlen(noise) - 2g))``. It is stored in
       the group entry and carried in the vector context
   * - Noise scale
     - For noise 0 the mantissa is 0xFFFF and the exponent 0. Otherwise the
       exponent is ``E = 41 + 2g - 2s - NE + p``, which is in 1 to 49
   * - Rotation
     - ``z[k] = sat_23(...)``, 23 bits per component
   * - Residual
     - ``u`` saturates to 23 bits per component
   * - Symbols
     - 6 bits per axis, odd values -31 to 31
   * - PED increment
     - ``PED = min(0xFFFF, PED_parent + min(0xFFFF, delta >> (17 - p)))``
   * - Narrow flag
     - Never set when the layer at detection index 0 is 1024-QAM
   * - Labels
     - 1024-QAM gives ``b`` = 5 label bits per axis by the same rule, 10 per
       layer, in either bit order
   * - ``m_out``
     - 40 LLR slots and 40 hard bits. Bit ``b`` of layer ``l`` is slot
       ``s = 10l + b``: LLR in ``tdata[s*LLR_W +: LLR_W]``, hard bit in
       ``tdata[40*LLR_W + s]`` (``tdata[s]`` in the hard-only build)
   * - Statistics
     - STAT_CLIP counts over the 40 LLRs of an RE

The noise exponent lets the 16-bit noise value keep better than 1% resolution
at any SNR from 20 to 50 dB for samples at -15 dBFS rms: NOISE_EXP 0 suits
20 dB and NOISE_EXP 9 suits 50 dB. The PED unit keeps the noise at 8 to 32 PED
LSB per complex sample where the clamp of ``p`` allows, and the exponent of the
noise scale takes it out again, so the LLR rule is unchanged.

8-layer build
~~~~~~~~~~~~~

A build with ``LAYERS_MAX`` = 8 follows every rule above, and those of the
1024-QAM build when ``QAM1024`` is also 1, with the changes listed here. A
build with ``LAYERS_MAX`` = 4 follows the rules above exactly. A job of 1 to 4
layers gives the same ``m_out`` beats and statistics in both builds, and only
its latency differs.

.. list-table:: Differences of the 8-layer build
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Rule in the build with ``LAYERS_MAX`` = 8
   * - Layers
     - LAYERS is 1 to 8. MODn, and Q1024 bit n in a build with 1024-QAM, select
       the modulation of layer n for n from 0 to 7 (MOD4 to MOD7 in CFG4)
   * - ``s_chan``
     - A group is 64 beats. Beat ``b`` holds H[a][l] with ``l = b / 8`` and
       ``a = b % 8``, and ``tlast`` marks beat 63. Every framing rule applies
       at that count
   * - QR rows
     - The noise-augmented matrix has 16 rows: antenna rows 0 to 7 and noise
       rows ``8+l`` for layers ``l`` from 0 to 7. Sums over a column (``P_l``,
       ``nu_l``, ``n``, the R entries) run over its 32 real components
   * - Column steps
     - Steps k from 0 to 7. Steps at or above N give zero rows and
       ``perm[k] = k``. Q holds all 16 rows in the accuracy bound
   * - PED coarsening
     - ``c = 1`` for a job of 5 to 8 layers, else 0
   * - Noise scale
     - The exponent is ``E - c``, with E as given for the build. It is in 0
       to 49. For noise 0 the mantissa is 0xFFFF and the exponent 0, as in
       every build
   * - Group entry
     - ``qh[k][a]`` for steps 0 to 7, eight diagonal entries, 28 off-diagonal
       entries ``(k, j)`` for ``k < j`` ordered by k then j, and perm, beta and
       rho for 8 steps
   * - Rotation
     - ``z[k]`` for k from 0 to N-1 saturates to 23 bits per component (24 with
       1024-QAM)
   * - Search
     - Levels 0 to 15. Levels ``2N`` to 15 pass their list on unchanged. A
       parent carries ``x[0..7]``. The residual saturates to 23 bits per
       component (24 with 1024-QAM)
   * - PED increment
     - ``PED = min(0xFFFF, PED_parent + min(0xFFFF, delta >> (17 - p + c)))``,
       with ``p = 0`` in a build without 1024-QAM
   * - ``m_out``
     - 64 LLR slots and 64 hard bits (80 and 80 with 1024-QAM). Bit ``b`` of
       layer ``l`` is slot ``s = 8l + b`` (``10l + b``): LLR in
       ``tdata[s*LLR_W +: LLR_W]``, hard bit in ``tdata[NB*LLR_W + s]`` with NB
       the number of slots (``tdata[s]`` in the hard-only build)
   * - Statistics
     - STAT_CLIP holds 27 bits and counts over the 64 (80) LLRs of an RE.
       STAT_SAT is unchanged

The coarser PED unit of a job of 5 to 8 layers keeps the sum of twice as many
dimensions inside the 16-bit PED, and the exponent of the noise scale takes it
out again, so the LLR rule is unchanged.

A-priori input build
~~~~~~~~~~~~~~~~~~~~

A build with ``PRIOR_INPUT`` = 1 takes a-priori LLRs from a channel decoder on
``s_prior`` and returns extrinsic LLRs, so that detection and decoding can
iterate. It follows every rule above, including those of the 1024-QAM and
8-layer builds where they apply, with the changes listed here for jobs with
PRIOR_EN = 1 (prior jobs). A job with PRIOR_EN = 0 follows the rules above
exactly and gives the ``m_out`` beats and statistics of the same job in a build
without the option. A build with ``PRIOR_INPUT`` = 0 never reads ``s_prior``,
holds ``s_prior_tready`` low and refuses PRIOR_EN at commit. ``PRIOR_INPUT`` = 1
with ``SOFT_OUTPUT`` = 0 stops elaboration with a message.

Prior stream. One ``s_prior`` beat carries the a-priori LLRs of one RE of a
prior job, in the order of ``s_samp``. Code ``L[s]`` in
``tdata[s*LLR_W +: LLR_W]`` is the signed prior of ``m_out`` LLR slot ``s``
(bit ``b`` of layer ``l``, in the job's bit order), in the output's scale
(LLR_SCALE/16 per natural unit) and positive for bit 0. ``tuser[7:0]`` carries
the slot number of the job and ``tlast`` marks the job's last RE. Each code is
clipped to ``[-LLR_CLIP, LLR_CLIP]`` as it is taken, and codes of slots outside
the job's layers and modulation are not read. The rotation unit takes an RE of
a prior job only when the ``s_samp`` stage and the ``s_prior`` stage both hold
a beat of it, so either stream can hold back the other. A pad RE, and every RE
of a prior job after its priors are cut (see below), takes no ``s_prior`` beat
and has zero priors.

.. list-table:: Prior framing
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Behaviour
   * - ``s_prior`` beat with the open prior job's slot number and ``tlast`` before the job's last RE
     - ``PRIOR_FRAME``. The beat is used. The job's priors are cut: its later REs have zero priors and take no beat
   * - The job's last RE, as ``s_samp`` framed it (by count, by ``tlast`` or by the pad RE of a slot change), taken without a beat carrying ``tlast``, priors not cut
     - ``PRIOR_FRAME``. Beats of that slot number up to and including the next ``tlast`` are dropped before the next prior job reads a beat. A beat of another slot number ends the drop and is handled as below
   * - ``s_prior`` beat of an older slot number than the open prior job's
     - ``PRIOR_FRAME``. The beat is dropped
   * - ``s_prior`` beat of a newer slot number than the open prior job's
     - ``PRIOR_FRAME``. The job's priors are cut. The beat waits for its own job
   * - Slot change, ``s_samp`` framing error or skipped job
     - The rules above apply to the job as ``s_samp`` framed it. A skipped job's beats are older than the next prior job's and are dropped by the slot rule
   * - Reset
     - ``s_prior_tready`` is low until ENABLE is set, as set out under Reset. The stage is emptied, and the next beat is taken as the first beat of a job

The beat at the ``s_prior`` stage output is examined only while ENABLE is 1 and
a prior job is open on the sample side with its priors not cut. Beats wait in
the stage while a job without priors is open, so a source may send priors ahead
of their job. The stage holds two beats and accepts at most one every 2
cycles, and it passes them on as the rotation unit takes them, dropped beats
at up to one a cycle.

Prior weight and PED unit. The QR unit gives every group of a prior job a PED
unit ``p``, which may be negative, and a prior weight mantissa ``Wm`` with 5
fraction bits, so that one prior code is worth ``W = Wm / 32`` PED LSB. With
the group's noise value ``n`` and ``n' = max(n, 1)``, the job's LLR_SCALE ``F``
(1 to 255) and ``f = bitlen(F)``, the group's exponent g, the job's NOISE_EXP
``NE`` (0 in a build without 1024-QAM) and the coarsening ``c`` of the 8-layer
build (0 otherwise):

1. ``rm = floor(2^(f+7) / F + 1/2)``, in 128 to 256, is read from a constant
   table of F at commit and kept with the job's configuration, so that
   ``16 / F = rm * 2^-(f+3)``.
2. ``X = n' * rm`` and ``k = 2g - NE - c - f - 10``.
3. ``p = min(15, max(-16, 3 - bitlen(X) - k))``.
4. ``h = k + p + 5``. ``Wm = usat_12(X << h)`` for h of at least 0, else
   ``Wm = usat_12(rnd(X, -h))``.
5. Noise scale: ``(y, s) = RSQRT(n')``, mantissa ``usat_16((y*y) >> 16)`` and
   exponent ``E = max(0, 41 + 2g - 2s - NE + p - c)``.

Where step 3 does not clamp, ``Wm`` is in 128 to 256 and W is 4 to 8 PED LSB.
Below ``p = -16`` the weight grows with the noise (up to ``Wm`` = 4095), and
above ``p = 15`` it falls below 4 PED LSB and, far above, to 0. The noise floor ``n' = 1`` sets the unit
and the noise scale of a group with zero noise, so priors enter the metric also
at zero noise. The QR unit's scaling, column steps and noise rows use ``n``
unchanged. A group of a job without priors has ``Wm = 0`` and the PED unit and
noise scale of its build.

Prior mapping. For each RE the rotation unit maps the clipped codes of used
slots to detection order with the group's permutation. Bit ``b`` of layer
``l < N`` (slot ``s = BL*l + b``, ``BL`` = 8, or 10 with 1024-QAM) of a layer
with ``B = log2(P)`` bits an axis belongs to the real axis (I) with label index
``n = b / 2`` when ``b`` is even and to the imaginary axis (Q) with ``n = (b -
1) / 2`` when it is odd, for BIT_ORDER 0, and to the real axis with ``n = b``
for ``b < B`` and to the imaginary axis with ``n = b - B`` for
``B <= b < 2B``, for BIT_ORDER 1. Slots with ``b >= 2B`` are not read. The
layer is detection index ``j`` with ``perm[N-1-j] = l``. Each bit gets the sign
``neg = (L < 0)`` and the penalty ``pen = rnd(|L| * Wm, 5)``, at most 16,252.

Metric. At level ``2j`` (``2j+1``) the penalty of axis value ``s`` of the
layer's constellation is
``T[s] = min(0xFFFF, sum_n pen_n * (a_n(s) != neg_n))`` over the axis's B
label bits, with ``a_n(s)`` the Gray label bit of Labels (LLR generation). The
child PED is

``PED = min(0xFFFF, PED_parent + (delta >> (17 - p + c)) + T[s])``

with ``delta`` as in Search. The children, their ranks and the sort key are
those of Search, so a parent's children need not come in PED order. With
``narrow`` set, level 2 of a prior job forms the first ``min(4, P)`` children
of each parent in Schnorr-Euchner order, keeps the 2 first in key order and
marks the others invalid. A child outside the cap is never formed, whatever
its prior.

Groups beyond the written count. An RE of a prior job whose group lies
beyond its bank's written count (a job closed early on ``s_chan``) has no
channel information. It takes its ``s_prior`` beat as any other RE, but its
codes are not used: it is detected as an RE without priors, with zero signs
and penalties, the zero entry's PED unit and noise scale, LLRs by the rule of
LLR generation and no extrinsic subtraction. Its hard bits, LLRs, flags and
statistics are those of the same RE in the same job with PRIOR_EN = 0: an LLR
is 0 wherever the list holds a counter-hypothesis and ``sg * LLR_CLIP``
otherwise. A pad RE keeps the rule of pad REs.

Extrinsic LLRs. The hard bits are those of the first entry. For each bit with
ML bit value ``a`` (``sg = +1`` for ``a = 0``, else ``-1``) and prior ``L``,
the counter-hypothesis is found as in LLR generation, and

``v = ((delta * M * F) >> E) - sg * 16 * L``, ``mag = (|v| + 8) >> 4``

The LLR is ``sg * min(mag, LLR_CLIP)`` for ``v >= 0`` and
``-sg * min(mag, LLR_CLIP)`` otherwise, and it is clipped when
``mag > LLR_CLIP``. A bit without a counter-hypothesis, or whose
counter-hypothesis has PED 0xFFFF, has the LLR ``sg * LLR_CLIP`` and counts as
clipped. For ``L = 0`` and a counter below 0xFFFF this is the rule of LLR
generation.

Statistics. STAT_CLIP counts the clipped extrinsic LLRs. STAT_SAT and the
saturated-PED flag keep their rule.

A prior job follows these rules whatever its codes are. With every code zero its
LLRs are those of the same job without priors up to the quantization of its own
PED unit and the saturation rule, so the two can differ by a few codes, and a hard
bit whose LLR is near zero can differ. One code is worth 4 to 8 PED LSB, so a
natural unit is ``LLR_SCALE/4`` to ``LLR_SCALE/2`` PED LSB, and a small
LLR_SCALE gives a coarse metric (below 16, coarser than 4 PED LSB per natural
unit).

Statistics
~~~~~~~~~~

At each job's last RE the output packer offers the job id, the number of
clipped LLRs and the number of REs whose final list held a valid entry with
PED 0xFFFF to the statistics FIFO of 8 entries. Pad REs add nothing to either
count.

Throughput and latency
----------------------

A lane accepts a vector every ``max(2, ceil(K/2))`` cycles. The block issues
one vector every ``max(2, ceil(K/2)/NUM_LANES)`` cycles while samples are
offered that often, which with two lanes is every 4 cycles at K=16. The
rotation unit can deliver one vector every 2 cycles. The target latency from
the last sample of a vector to its output beat is at most 200 cycles at K=16.
The dispatcher gives each lane 64 result entries (256 in the 8-layer builds)
and dispatches a vector only to a lane with a free entry, so while ``m_out``
is held at most that many vectors a lane are held between dispatch and
``m_out``, besides the rotation unit's queue and the input stages.

In the 1024-QAM build the same figures hold: one vector every 4 cycles at K=16
with 4 layers, 8 antennas and 1024-QAM, and at most 200 cycles from a vector's
last sample to its output beat.

In the 8-layer build the QR unit takes one group every 64 cycles for every
layer count, so a job with fewer than 16 REs a group is limited by the QR
unit. The block issues one vector every 4 cycles at K=16 with 8 layers, 8
antennas and 256-QAM. The target latency is at most 380 cycles at K=16 for
every job of that build. A job of 1 to 4 layers passes through levels 8 to 15
with their timing, so its latency there is longer than in the default build.

In the a-priori input build a prior job takes one RE every 2 cycles when both
``s_samp`` and ``s_prior`` offer a beat that often. The block issues one vector
every 4 cycles at K=16 with 4 layers, 8 antennas and 256-QAM with neither input
stalled, and the target latency from a vector's last sample to its output beat
is at most 200 cycles at K=16 (380 in the 8-layer build with the option).
