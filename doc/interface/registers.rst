Registers
=========

``dr_regs`` is an AXI4-Lite slave with 32-bit data and an 18-bit byte
address. It accepts a new read and a new write in every cycle when its
responses are taken, and the read and write channels are independent. Only
aligned 32-bit accesses are defined. A write with any ``wstrb`` bit low
answers ``SLVERR`` and changes nothing, whatever its address. An address
that maps to no register answers ``SLVERR`` (read data zero, a write changes
nothing). Registers live below ``0x10000`` and the two capture buffers
above it.

Access types: ``RW`` read-write, ``RO`` read-only (a write is ignored and
answers ``OKAY``), ``W1C`` write one to clear, ``W1P`` write one to pulse
(reads zero), ``RC`` read clears. Shadowed registers (``S`` in the tables)
read back the shadow value and reach the logic only through a commit. Every
register resets to zero except ``ID`` and ``BUILD``. Bits not named in the
tables read zero and ignore writes. A per-path bit of a path that the build
does not have (in ``PATH_ENABLE`` and in ``ADAPT_CTRL`` bits 15:8) reads
zero and ignores writes, and so does a ``PAIR_CTRL`` bit of a pair whose odd
path the build does not have. The path bits of ``IRQ_ENABLE`` are stored for
all eight paths.

Transfer timing
---------------

Every ready and valid signal of the port is driven by a flop, so none of
them follows an input in the same cycle. The write address, write data and
read address channels each have one holding register, and the channel's
ready is low exactly while its register is full. ``awready`` and ``wready``
are independent, so the address and the data of a write can be taken in
different cycles. An address taken before its data, or data before its
address, waits in its holding register, and that channel's ready stays low
until the pair moves on. In what follows ``h`` is the cycle of the later of
the two write handshakes, or of the read handshake.

A write goes straight into the write slot when the slot is empty in cycle
``h`` or empties in it. It then takes effect at the end of cycle ``h + 1``
and ``bvalid`` rises in ``h + 2``. Otherwise the write waits in the holding
registers until the write ahead of it leaves the slot in some cycle ``f``,
takes effect at the end of ``f + 1`` at the earliest, and both readies are
low from ``h + 1`` to ``f``. The write ahead leaves the slot in the cycle
before its ``bvalid`` rises. It stays longer while the response before it
still waits for ``bready``, while it is a held shadow write, and while it
waits for the actuator or the engine. Writes take effect in the order they
were accepted.

A read goes straight into the address stage when the stage is empty in
cycle ``h`` or empties in it. It samples its register in ``h + 1`` (a read
that clears takes effect at the end of that cycle) and ``rvalid`` rises in
``h + 2``. Otherwise the read waits in the holding register, enters the
stage in the cycle in which the read ahead moves on, and ``arready`` is low
from ``h + 1`` to that cycle.
When ``rready`` is low the read waits, and the register is sampled in the
cycle in which the read moves to the response.

A ``METER_PEAK`` read spends one more cycle in the address stage, because
the clear that it sends to the path must leave a register and still reach
the meter in the cycle that samples it. The read prepares in the first cycle in
the stage (``h + 1`` when it went straight in) in which the response
register is empty or its response is taken, and samples the meter in the
next cycle, ``h + 2`` at the earliest, with ``rvalid`` in ``h + 3``. Back-to-back ``METER_PEAK`` reads therefore
move one every two cycles, and the reads behind one wait a cycle.

Accesses to the adaptation engine range and the capture buffers are
forwarded to the engine, one at a time. A forwarded write stays in the write
slot, and a forwarded read in the address stage, until the engine has
answered, so their responses come later than ``h + 2`` by the engine's own
latency and later accesses of the same channel wait behind them. When a
forwarded write and a forwarded read both wait, the channel that was not
served last goes first. Every other address keeps the timing above.

Writes to shadowed registers and to ``CTRL`` are held from the commit
decision cycle until the commit has been applied (see the TDD section). A
write through ``LUT_DATA``, ``STRUCT_WRITE`` or ``DPD_COMMIT`` is offered to
the path's actuator arbiter in the cycle after it enters the write slot
(``h + 1`` when it does not wait). The arbiter always takes it in that
cycle, because its register is empty whenever ``dr_regs`` offers a request,
and offers it to the actuator from the next cycle on (see the adaptation
engine section, "Software and the loop on one actuator"). The response
waits for the answer, and ``bvalid`` rises two cycles after the answer
cycle. With the loop quiet and the actuator ready, or with ``dpd_lock``
high, the answer comes in ``h + 3`` and ``bvalid`` rises in ``h + 5``.

Number the rising clock edges at which ``rst_n`` is sampled high as 1, 2,
3 and so on. The reset synchronizer releases the block after edge 2, and
the ready signals are registered, so they are sampled low at edges 1 to 3
and a transfer can be accepted from edge 4 on.

Address map
-----------

.. list-table::
   :header-rows: 1

   * - Range
     - Block
   * - ``0x00000`` to ``0x000FF``
     - Global control and status
   * - ``0x00100`` to ``0x001FF``
     - TDD window table
   * - ``0x01000 + 0x1000 * p``
     - Path ``p``, for ``p`` from 0 to 7
   * - ``0x09000`` to ``0x09FFF``
     - Adaptation engine
   * - ``0x0A000 + 0x100 * p``
     - Receive page of path ``p``, for ``p`` from 0 to 7
   * - ``0x10000`` to ``0x17FFF``
     - Reference capture buffer, sample ``n`` at ``0x10000 + 4n``
   * - ``0x18000`` to ``0x1FFFF``
     - Observation capture buffer, sample ``n`` at ``0x18000 + 4n``

A path block or receive page of a path that the build does not have answers
``SLVERR``. The adaptation engine range and the capture buffers are
described in the adaptation engine section.

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Offset
     - Name
     - Type
     - Fields
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x44524645``
   * - ``0x004``
     - ``BUILD``
     - RO
     - 3:0 paths, 7:4 carriers, 11:8 generators per stage, 15:12 branches
   * - ``0x008``
     - ``CTRL``
     - RW
     - 0 ``COMMIT_ARM`` (write one to arm, write zero has no effect, clears
       when the commit is applied)
   * - ``0x00C``
     - ``STATUS``
     - RO
     - 0 ``COMMIT_ARMED``, 1 ``COMMIT_TAKEN`` (taken and waiting for its
       strobe), 2 ``SYNCHRONIZED``, 3 ``EPOCH``, 11:4 ``BUILD_BUSY`` per path
   * - ``0x010``
     - ``IRQ_STATUS``
     - W1C
     - 7:0 PA protection tripped per path, 8 commit applied, 9 commit
       deferred, 10 window table late, 11 strobe mismatch, 12 strobe
       missing, 23:16 adaptation engine events (see the adaptation engine
       section)
   * - ``0x014``
     - ``IRQ_ENABLE``
     - RW
     - Same bits as ``IRQ_STATUS``
   * - ``0x018``
     - ``EVENT_STATUS``
     - W1C
     - 0 commit deferred, 1 window table late, 2 strobe mismatch, 3 strobe
       missing
   * - ``0x01C``
     - ``PATH_ENABLE``
     - RW, S
     - 7:0 path enable
   * - ``0x020``
     - ``PAIR_CTRL``
     - RW, S
     - 3:0 pair mode of pair ``k``, which is paths ``2k`` and ``2k + 1``
       (see the pair section)

TDD window table
----------------

All fields are shadowed and in cycles of DAC time.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Offset
     - Name
     - Type
     - Fields
   * - ``0x100``
     - ``TDD_FRAME_LENGTH``
     - RW, S
     - 21:0 cycles between frame strobes (3,686,400 for 10 ms)
   * - ``0x104``
     - ``TDD_PERIOD``
     - RW, S
     - 21:0 pattern period in cycles, a divisor of the frame length
   * - ``0x108``
     - ``TDD_RAMP``
     - RW, S
     - 3:0 ``ramp_log2``, ramp length ``2^ramp_log2`` samples, 0 for none,
       values above 8 act as 8
   * - ``0x110 + 8w``
     - ``WIN_START[w]``
     - RW, S
     - 31 enable, 21:0 first cycle of window ``w`` in the period
   * - ``0x114 + 8w``
     - ``WIN_STOP[w]``
     - RW, S
     - 21:0 first cycle after window ``w``

Path registers
--------------

Offsets are from the path base ``0x1000 + 0x1000 * p``.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Type
     - Fields
   * - ``0x000``
     - ``PATH_CTRL``
     - RW, S
     - 0 DPD enable, 2:1 CFR stages (0 to 2), 4 NCO sync enable, 7:5 NCO
       sync source path
   * - ``0x010 + 0x10 * c``
     - ``CAR_CFG[c]``
     - RW, S
     - 0 enable, 2:1 rate (0 122.88, 1 61.44, 2 30.72 MS/s, 3 reserved),
       31:16 gain
   * - ``0x014 + 0x10 * c``
     - ``CAR_NCO[c]``
     - RW, S
     - 31:0 phase step per 737.28 MS/s sample
   * - ``0x050``
     - ``CFR1_CFG``
     - RW, S
     - 15:0 threshold magnitude, 21:16 half window ``W`` (16 to 32)
   * - ``0x054``
     - ``CFR2_CFG``
     - RW, S
     - As ``CFR1_CFG`` for stage 2
   * - ``0x058``
     - ``CLIP_CFG``
     - RW, S
     - 15:0 clip threshold magnitude
   * - ``0x060``
     - ``TX_GAIN``
     - RW, S
     - 15:0 gain, 31:16 backoff gain
   * - ``0x064``
     - ``PROTECT_THRESHOLD``
     - RW, S
     - 31:0 threshold on the short-window power sum
   * - ``0x068``
     - ``METER_CFG``
     - RW, S
     - 3:0 average window ``meter_log2``
   * - ``0x080``
     - ``PATH_STATUS``
     - RO
     - 0 active bank, 2:1 bank valid, 4:3 bank pending, 5 protection
       latched, 7:6 pulse bank valid of the active pulse per stage, 8 pair
       mode as applied to the path (``dr_path_cfg_t.pair``)
   * - ``0x084``
     - ``PATH_CMD``
     - W1P
     - 0 clear PA protection
   * - ``0x090``
     - ``LUT_ADDR``
     - RW
     - 6:0 bin, 10:8 branch, 12 bank
   * - ``0x094``
     - ``LUT_DATA``
     - W1P
     - 15:0 I, 31:16 Q of the entry. A write sends one LUT write to the
       actuator and the bin in ``LUT_ADDR`` then increments
   * - ``0x098``
     - ``STRUCT_SAMPLE_DELAY``
     - RW
     - ``4k+3:4k`` sample delay ``m_k`` of branch ``k``
   * - ``0x09C``
     - ``STRUCT_BIN_DELAY``
     - RW
     - ``4k+3:4k`` bin delay ``l_k`` of branch ``k``
   * - ``0x0A0``
     - ``STRUCT_WRITE``
     - W1P
     - 7:0 branch enables, 8 bank. A write sends the structure with the two
       delay registers and ``STRUCT_SOURCE`` to the actuator
   * - ``0x0A4``
     - ``DPD_COMMIT``
     - W1P
     - 0 bank, 1 at the next frame strobe. A write sends the commit
   * - ``0x0A8``
     - ``DPD_REFUSED``
     - W1C
     - 0 LUT write refused, 1 structure write refused, 2 commit refused
   * - ``0x0AC``
     - ``STRUCT_SOURCE``
     - RW
     - ``2k+1:2k`` index source of branch ``k`` (0 own, 1 partner, 2 joint,
       3 reserved and taken as own)
   * - ``0x100 + 4c``
     - ``CNT_UNDERFLOW[c]``
     - RC
     - Carrier ``c`` FIFO underflows
   * - ``0x110``
     - ``CNT_COMBINER_SAT``
     - RC
     - Combiner saturations
   * - ``0x114``, ``0x118``
     - ``CNT_CFR_DROPPED[s]``
     - RC
     - Peaks dropped by stage ``s``
   * - ``0x11C``
     - ``CNT_DPD_SAT``
     - RC
     - Actuator output saturations
   * - ``0x120``
     - ``CNT_TX_SAT``
     - RC
     - Output stage saturations
   * - ``0x124``
     - ``CNT_PROTECT``
     - RC
     - PA protection events
   * - ``0x140``
     - ``METER_AVG``
     - RO
     - Sliding-window average power
   * - ``0x144``
     - ``METER_PEAK``
     - RC
     - Peak ``|x|^2`` since the last read

A write through ``LUT_DATA``, ``STRUCT_WRITE`` or ``DPD_COMMIT`` that the
actuator refuses answers ``SLVERR`` and sets the matching ``DPD_REFUSED``
bit. Its write response waits until the actuator has answered. The bin in
``LUT_ADDR`` increments after every ``LUT_DATA`` write, refused or not, and
wraps from 127 to 0. A ``DPD_COMMIT`` with bit 1 set swaps the bank at a
frame strobe as described in the DPD section.

Counters are 32 bits and saturate at ``0xFFFFFFFF``. A read returns the
count and clears it. An increment in the cycle of the clearing read is kept,
so the counter reads one on the next read. A counter counts the cycles in
which its event is high. An event flag raised by a unit in cycle ``t`` is
counted at the end of cycle ``t + 1``, because the path registers it once.

Dual-band registers
-------------------

These registers and fields serve the pairs of the dual-band section. The
first three rows are in the global and path blocks above, and the rest in
the adaptation engine range, whose section gives their rules. Every one
resets to zero. Only ``PAIR_CTRL`` is shadowed. The engine settings are
taken by the loop like the other engine settings: ``CAP_LOOP_DELAY1`` at
the settle step of a visit, and ``ADAPT_SOURCE`` with the other basis
registers, between iterations.

.. list-table::
   :header-rows: 1
   :widths: 26 20 10 44

   * - Register or field
     - Address
     - Type
     - Use
   * - ``PAIR_CTRL``
     - ``0x00020``
     - RW, S
     - 3:0 pair mode of pair ``k``
   * - ``PATH_STATUS`` bit 8
     - path ``0x080``
     - RO
     - Pair mode as applied to the path
   * - ``STRUCT_SOURCE``
     - path ``0x0AC``
     - RW
     - Index sources sent with ``STRUCT_WRITE``, 2 bits per branch
   * - ``ADAPT_STATUS`` bit 7
     - ``0x09004``
     - RO
     - The current visit is a pair visit
   * - ``ADAPT_LAST_REJECT`` bits 3, 8
     - ``0x09048``
     - RO
     - Bit 3 of the status, for code 8 ``DR_CAP_PAIR_CHANGE``, and the
       pair-capture bit
   * - ``CAP_LOOP_DELAY1``
     - ``0x0904C``
     - RW
     - 9:0 coarse loop delay of receiver 1
   * - ``PAIR_STATUS``
     - ``0x09050``
     - RO
     - 3:0 pair mode as the loop holds it
   * - ``PATH_ADAPT_STATUS[p]`` bits 3, 4
     - ``0x09118 + 0x40 * p``
     - RO
     - Band held at the last pair visit, skipped for a partner or joint
       source while unpaired
   * - ``ADAPT_SOURCE[p]``
     - ``0x0912C + 0x40 * p``
     - RW
     - Index sources of the loop's basis, 2 bits per branch
   * - ``CNT_HOLD[p]``
     - ``0x09130 + 0x40 * p``
     - RC
     - Pair visits in which the band of the path was held

A pair capture uses the capture-buffer windows with band A in samples 0 to
4,095 and band B from sample 4,096 on (see the adaptation engine section,
"Reading a pair capture").

Simultaneous events
-------------------

These outcomes hold when two things meet in one cycle:

* A write of one to an ``IRQ_STATUS``, ``EVENT_STATUS`` or ``DPD_REFUSED``
  bit in the cycle in which its source sets it leaves the bit set.
* When the commit is taken, a shadow write that would take effect in the
  decision cycle or later is held and lands in the apply cycle, so it
  belongs to the next commit. A shadow write that takes effect before the
  decision cycle is part of the commit. A deferred commit holds nothing.
* A ``COMMIT_ARM`` write that takes effect in the decision cycle misses
  that decision. ``COMMIT_ARMED`` reads 1 from the next cycle, and the commit
  is late as described in the TDD section.
* While the timer is unsynchronized, the decision is taken in the cycle of
  the strobe itself, so an arm must read 1 in the strobe cycle to be applied
  at that strobe.
* A ``METER_PEAK`` read clears the meter in the cycle ``s`` in which it
  samples it. It returns the largest power on ``dac_data`` from the sample
  cycle of the previous clearing read up to ``s - 1``, and the power of cycle
  ``s`` is kept for the next read, so no sample is lost (see the output stage
  section). For example, reads that sample in cycles 100 and 104 return the
  peak of cycles 100 to 103 with the second read.
* The protection bit of a path in ``IRQ_STATUS`` is set at the end of the
  same cycle in which ``CNT_PROTECT`` counts the event.

Receive pages
-------------

Each path with a receive chain has a page of 64 registers at
``0x0A000 + 0x100 * p``. Its settings are shadowed like every other
configuration register, so they are committed by the same ``COMMIT_ARM``
and held by the same commit, and they reach ``dr_rx_path`` at the path's
receive switch point (see the TDD section, "Receive window and switch
point"). An offset in the page that no row names answers ``SLVERR``.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Type
     - Fields
   * - ``0x000``
     - ``RX_CTRL``
     - RW, S
     - 0 receive enable, 1 continuous reception, 4 NCO sync enable, 7:5 NCO
       sync source path
   * - ``0x004``
     - ``RX_GUARD``
     - RW, S
     - 9:0 ``guard_tx_rx``, 25:16 ``guard_rx_tx``, in cycles
   * - ``0x008``
     - ``RX_OFFSET``
     - RW, S
     - 9:0 signed offset ``o`` from DAC time to ADC time in cycles, -512 to
       468 (469 to 511 act as 468)
   * - ``0x010 + 0x10 * c``
     - ``RX_CAR_CFG[c]``
     - RW, S
     - 0 enable, 2:1 rate (0 122.88, 1 61.44, 2 30.72 MS/s, 3 reserved),
       31:16 gain
   * - ``0x014 + 0x10 * c``
     - ``RX_CAR_NCO[c]``
     - RW, S
     - 31:0 phase step per 737.28 MS/s sample
   * - ``0x050``
     - ``AGC_CTRL``
     - RW, S
     - 0 manual mode, 13:8 manual attenuator code, 19:16 ``block_log2``,
       31:24 analog latency in cycles
   * - ``0x054``
     - ``AGC_HIGH``
     - RW, S
     - 31:0 high threshold on the block peak ``|x|^2``
   * - ``0x058``
     - ``AGC_LOW``
     - RW, S
     - 31:0 low threshold on the block mean ``|x|^2``
   * - ``0x05C``
     - ``AGC_STEP``
     - RW, S
     - 5:0 attack step, 13:8 release step, 23:16 quiet blocks
   * - ``0x080``
     - ``RX_STATUS``
     - RO
     - 5:0 attenuator code on ``rx_atten``, 8 overload, 9 receive epoch
   * - ``0x084``
     - ``RX_IRQ_STATUS``
     - W1C
     - 0 ``adc_valid`` drop, 1 overload, 2 ADC overrange, 3 attack,
       4 release, ``8+c`` FIFO drop of carrier ``c``, ``12+c`` saturation of
       carrier ``c``
   * - ``0x088``
     - ``RX_IRQ_ENABLE``
     - RW
     - Same bits as ``RX_IRQ_STATUS``
   * - ``0x0C0``
     - ``CNT_RX_OVERRANGE``
     - RC
     - Cycles with ``adc_overrange`` counted by the AGC
   * - ``0x0C4``
     - ``CNT_RX_VALID_DROP``
     - RC
     - ``adc_valid`` drops
   * - ``0x0C8``
     - ``CNT_RX_ATTACK``
     - RC
     - Attack steps
   * - ``0x0CC``
     - ``CNT_RX_RELEASE``
     - RC
     - Release steps
   * - ``0x0D0``
     - ``CNT_RX_OVERLOAD``
     - RC
     - Overloads at the largest attenuator code
   * - ``0x0E0 + 4c``
     - ``CNT_RX_FIFO_DROP[c]``
     - RC
     - Samples dropped by carrier ``c``
   * - ``0x0F0 + 4c``
     - ``CNT_RX_SAT[c]``
     - RC
     - Output saturations of carrier ``c``

The fields map one to one onto ``dr_rx_cfg_t``: ``RX_CTRL`` holds
``enable``, ``timing.continuous`` and the NCO phase load of ``ddc``,
``RX_GUARD`` and ``RX_OFFSET`` the rest of ``timing``, the carrier
registers ``ddc.carrier[c]``, and the four AGC registers ``agc``. The
events that the counters and interrupt bits count are the fields of
``dr_rx_event_t`` from ``dr_rx_path``, and the receive epoch is
``side.epoch`` of the path. Counters and ``RX_IRQ_STATUS`` follow the rules
of the path counters and ``IRQ_STATUS`` above: 32 bits saturating at
``0xFFFFFFFF``, cleared by their read with an increment in that cycle kept,
an event of cycle ``t`` counted and its status bit set at the end of cycle
``t + 1``, and a set winning over a write of one in the same cycle. The
``irq`` output is also high while any ``RX_IRQ_STATUS`` bit of any path is
set together with its enable bit.

Accesses to the receive pages are forwarded to ``dr_regs_rx`` one at a
time, like the adaptation engine range, so their responses come later than
``h + 2``. The page takes a request in the cycle in which it arrives. A
write takes effect at the end of that cycle, and a read samples its register
in it (a read that clears takes effect at the end of it). A write to a
shadowed page register is not taken while the commit holds shadow writes,
from the decision cycle to the apply cycle, so it lands after the apply
cycle and belongs to the next commit, as other shadow writes do. The page
takes one request at a time, so a page read waits behind a held page write.

A build without receive chains (``CFG.rx_chains = 0``) answers every address
from ``0x0A000`` to ``0x0AFFF`` with ``OKAY`` and with the timing of a
forwarded page access. Reads return zero and writes change nothing.
