Registers
=========

``dr_regs`` is an AXI4-Lite slave with 32-bit data and an 18-bit byte
address. It accepts a new read and a new write in every cycle when its
responses are taken, and the read and write channels are independent. Only
aligned 32-bit accesses are defined. ``wstrb`` is ignored and every write
writes the whole register. An address that maps to no register answers
``SLVERR`` (read data zero, a write changes nothing). Registers live below
``0x10000`` and the two capture buffers above it.

Access types: ``RW`` read-write, ``RO`` read-only (a write is ignored and
answers ``OKAY``), ``W1C`` write one to clear, ``W1P`` write one to pulse
(reads zero), ``RC`` read clears. Shadowed registers (``S`` in the tables)
read back the shadow value and reach the logic only through a commit.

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
   * - ``0x10000`` to ``0x17FFF``
     - Reference capture buffer, sample ``n`` at ``0x10000 + 4n``
   * - ``0x18000`` to ``0x1FFFF``
     - Observation capture buffer, sample ``n`` at ``0x18000 + 4n``

A path block of a path that the build does not have answers ``SLVERR``.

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
     - 0 commit armed, 1 commit taken and waiting for its strobe, 2 timer
       synchronized, 3 epoch, 11:4 pulse builds busy per path
   * - ``0x010``
     - ``IRQ_STATUS``
     - W1C
     - 7:0 PA protection tripped per path, 8 commit applied, 9 commit
       deferred, 10 window table late, 11 strobe mismatch, 16 and up
       adaptation engine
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
       at most 8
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
   * - ``0x010 + 0x10c``
     - ``CAR_CFG[c]``
     - RW, S
     - 0 enable, 2:1 rate (0 122.88, 1 61.44, 2 30.72 MS/s), 31:16 gain
   * - ``0x014 + 0x10c``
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
       latched, 7:6 pulse bank valid of the active pulse per stage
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
     - 15:0 I, 31:16 Q of the entry; a write sends one LUT write to the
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
     - 7:0 branch enables, 8 bank; a write sends the structure with the two
       delay registers to the actuator
   * - ``0x0A4``
     - ``DPD_COMMIT``
     - W1P
     - 0 bank, 1 at the next frame strobe; a write sends the commit
   * - ``0x0A8``
     - ``DPD_REFUSED``
     - W1C
     - 0 LUT write refused, 1 structure write refused, 2 commit refused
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
bit. Its write response waits until the actuator has answered.

Counters are 32 bits and saturate at ``0xFFFFFFFF``. A read returns the
count and clears it. An increment in the cycle of the clearing read is kept,
so the counter reads one on the next read.
