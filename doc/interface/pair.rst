Dual-band pairs
===============

A dual-band radio drives one PA with two bands that are far enough apart to
need their own path, DAC and upconversion. The PA mixes them, so the
distortion of each band depends on the envelope of the other, and two
observation receivers, each tuned to one band, watch the same coupler. We
build this from two adjacent paths. Paths ``2k`` and ``2k + 1`` form pair
``k``, with band A on the even path and band B on the odd path. Receiver 0
(``obs_*``) returns band A and receiver 1 (``obs1_*``) band B.

Pair mode is a committed setting of each pair, so pairs and single-band
paths run side by side. An eight-path build can, for example, run pairs 0
and 3 and four single-band paths 2 to 5. CFR, the gain, the ramps and the
meters stay per path. Note that the PA then sees a crest factor up to 3 dB
above each band's own, because the two bands are clipped separately.

In pair mode four things change:

* Each actuator can index a branch by its own magnitude, by the partner's
  magnitude or by the mean power of both bands, so the cross terms of the
  PA can be modelled.
* Every bank swap is a pair swap, so both bands always change sets at the
  same output sample.
* PA protection compares the summed power of both paths with one threshold
  and backs off both paths together.
* The adaptation engine captures both bands at once and adapts the pair as
  one unit.

Out of pair mode every unit behaves as the other sections describe.

Pair mode
---------

``PAIR_CTRL`` bit ``k`` sets pair mode for pair ``k``. It is shadowed like
every other configuration register, so it takes effect in the apply cycle
of a commit (see the section on configuration and commit). ``dr_regs``
copies the bit into ``dr_path_cfg_t.pair`` of both paths of the pair, and
``PATH_STATUS`` bit 8 shows it. A pair needs both of its paths in the build.
With an odd ``CFG.paths`` the last path has no partner, its pair bit is
always 0, and the ``PAIR_CTRL`` bit of that pair reads zero and ignores
writes.

Pair mode does not enable anything on its own. The paths keep their own
``PATH_ENABLE``, ``PATH_CTRL`` and adaptation enables. The loop adapts a
pair only when both of its paths are adapting (see the adaptation engine
section, "Pair visits").

The TDD window table is common to all paths, so both paths of an enabled
pair open and close their windows in the same cycles.

Actuator in pair mode
---------------------

Each actuator computes its own ``|x|^2`` for both lanes, and in pair mode
it also receives the partner's, aligned to the same sample time. Every
branch has a 2-bit index source in its bank's structure
(``dr_dpd_struct_t.source``, type ``dr_index_source_e``):

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Code
     - Name
     - Bin of branch ``k`` for sample ``n``
   * - 0
     - ``DR_SOURCE_OWN``
     - Bin of the path's own ``|x(n)|^2``, as out of pair mode
   * - 1
     - ``DR_SOURCE_PARTNER``
     - Bin of the partner's ``|x_P(n)|^2``
   * - 2
     - ``DR_SOURCE_JOINT``
     - Bin of ``floor((|x_A(n)|^2 + |x_B(n)|^2) / 2)``
   * - 3
     - reserved
     - Taken as own

All three go through the squared bin edges of the actuator section, so they
share the 128-bin grid and the bin centres that the loop regenerates with.
A branch indexed by the partner models the cross terms
``x_A * |x_B|^j``, and with joint branches the third- and fifth-order
cross terms are exactly representable. The source swaps with the LUTs like
the rest of the structure. After reset the structure is all zero, so every
branch indexes by its own magnitude. The partner power crosses between
paths 2k and 2k+1 in every mode, so out of pair mode a partner branch simply
sees the neighbour's signal. Only the last path of an odd build has no
neighbour, and there the partner power is zero, so a partner branch reads
bin 0 and a joint branch the bin of half the own power. Software may load
such a structure on an unpaired path, but the loop does not adapt an
unpaired path whose adaptation basis names these sources (see below).

In pair mode every swap is a pair swap. A bank committed on one path, by
the loop or by software, immediately or at the strobe, stays pending until
the partner also has a pending bank. Both then swap in one cycle: at the
pair swap pulse of ``dr_adapt`` for the loop's commits and at the frame
strobe for software commits. A software commit that asked for an immediate
swap also waits for the strobe. The actuator cannot tell the two kinds of
commit apart, so a frame strobe that falls between the loop's second commit
and its pulse swaps the pair itself, and the pulse then finds nothing
pending. The actuator latency is unchanged.

The index sources, the partner magnitude and the pair swap are specified to
the cycle in the actuator section, subsections "Index sources" and "Pair
swap".

Output stage in pair mode
-------------------------

The two bands add in the shared PA, so per-path thresholds cannot both
protect it and avoid false trips. For example, bands at 0.6 of the PA limit
each put 1.2 of it into the PA, while one band alone may run at 0.7. In pair
mode each path therefore sends its short-window power sum to its partner
through one register each way, the sum of both is compared with the even
path's ``PROTECT_THRESHOLD``, and a trip latches protection on both paths.
Each path switches to its own backoff gain within 32 samples (16 cycles) of
the sample that completed the window, the exchange included. Either path's
protection makes the loop skip the pair. The odd path's
``PROTECT_THRESHOLD`` is not used in pair mode.

The exchange, the trip cycle and the clear are specified in the output
stage section, subsection "Pair protection".

Observation receivers
---------------------

Receiver 1 has the port group ``obs1_data``, ``obs1_valid`` and
``obs1_overrange``, in the format of ``obs_*``. Only pair captures use it,
and its samples are ignored in every other cycle. For a pair capture the
loop sets ``obs_select`` to the even path of the pair, and the switch is
expected to route the pair's coupler to both receivers, receiver 0 tuned to
band A and receiver 1 to band B. Each receiver has its own coarse loop delay
(``CAP_LOOP_DELAY`` and ``CAP_LOOP_DELAY1``), because the two receive chains
need not have the same latency.

Adaptation of a pair
--------------------

One pair visit makes one capture of four streams at once (reference and
observation of band A, reference and observation of band B, up to 4,096
samples each), then runs alignment, correlation and the solve for band A
and then for band B. Each band is judged against its own last good set. The
loop writes both idle banks, commits both as pending and sends one pair swap
pulse, so both bands change sets at the same output sample. The pair is
judged, rolled back, converged and protected as one unit. A band whose
reference is below the capture's power floor, for example one whose
carriers are all off, is held: its set is rewritten unchanged and the other
band keeps adapting. The pair iteration, from the end of the capture to the
pair swap, must fit the 600,000 cycles of the specification with 4,096
samples and 32 coefficients per band.

The round robin visits a pair in the slot of its even path and skips the
odd path. A change of pair mode is taken between iterations and loads the
identity set into both paths, and so does enabling DPD on a path of a pair.
An unpaired path whose adaptation basis names a partner or joint source is
skipped and flagged, because a single-band capture holds no partner
reference to fit it from.

The capture, the per-band alignment and correlation, the pair visit, its
judgement and its status are specified in the adaptation engine section,
subsections "Pair captures" and "Pair visits".

Reset
-----

There is one clock domain, so a reset always takes both paths of a pair
together. It clears ``PAIR_CTRL``, shadow and active, so every path leaves
reset unpaired, and it clears the loop's pair modes, ``PAIR_STATUS``, the
held and skip bits and ``CNT_HOLD``. Both banks of every actuator are
invalid, every structure is zero (own source on every branch), and no bank
is pending, so no pair swap can be waiting. A pair capture or pair visit in
progress is abandoned with no response and no swap, as a single-band one
is. After reset pair mode returns only through a commit, and the first
pair visit after it starts with an identity load of both paths.

Registers of the feature
------------------------

``PAIR_CTRL`` sets the pairs, ``STRUCT_SOURCE`` and ``ADAPT_SOURCE`` hold the
index sources of software loads and of the loop's basis, ``CAP_LOOP_DELAY1``
is the coarse loop delay of receiver 1, and a few status bits and counters
show the loop's view of each pair. The registers section lists them all in
its subsection "Dual-band registers".

Timing examples
---------------

The examples use a two-path build with pair 0 and the loop running.

*Turning pair mode on.* Software writes ``PAIR_CTRL = 1`` and arms the
commit. In the apply cycle both paths take ``pair = 1``, and
``PATH_STATUS`` bit 8 reads 1 on both from then on. From the same commit the
actuators exchange their powers and swap only in pairs, and the output
stages compare the summed power. A loop visit already running on path 0 or
1 goes on under its old mode. Its capture, if it spans the change, is
rejected with ``DR_CAP_PAIR_CHANGE``. At the next idle point the loop takes
the new mode (``PAIR_STATUS`` bit 0 reads 1) and marks both paths for an
identity load. The first pair visit loads the identity set into both idle
banks, commits both as pending and sends the pair pulse, and the active
bank (``PATH_STATUS`` bit 0) of both paths changes in the same cycle. The
visit then captures both bands.

*A converged pair takes a software set.* Software loads a set into the
idle bank of path 1 and commits it with bit 1 of ``DPD_COMMIT`` clear. In
pair mode the commit is held: ``PATH_STATUS`` bits 4:3 show the bank
pending, and the loop skips the pair, because one of its paths has a
pending bank. Band B keeps its old set on the DAC. Software then loads and
commits path 0. At the next frame strobe both actuators swap in the same
cycle, and the first pairs from the new banks reach ``dac_data`` of both
paths in the same cycle. At its next visit the loop sees that the active
banks are not the banks it committed and regenerates its own sets into both
idle banks, exactly as it does on a single path. A set that the loop should
adapt from is loaded through ``COEFF_LOAD`` instead.

*Overpower on the pair.* Each band runs at a mean power of 0.6 of the even
path's threshold, so neither would trip alone. Their sum is 1.2 of it, so
protection trips on both paths and both reach their backoff gain within 32
samples. The loop skips the pair until protection is clear on both paths.
Other paths go on adapting.
