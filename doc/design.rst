=================
Darter-DFE design
=================

Darter-DFE runs on one 368.64 MHz clock. Each of the eight paths turns up to
four carrier streams into a 737.28 MS/s composite at two samples per cycle,
reduces its crest factor, predistorts it and gates it to the DAC. One
adaptation engine is shared by all paths, and every path has a receive chain
that sets its ADC attenuator and channelizes the ADC into up to four
carriers. The sections below describe each
unit for a new colleague. The port-level behaviour and the arithmetic are in
the interface specification, and this document does not repeat them.

.. include:: design/top.rst
.. include:: design/common.rst
.. include:: design/duc.rst
.. include:: design/cfr.rst
.. include:: design/dpd.rst
.. include:: design/txout.rst
.. include:: design/adapt.rst
.. include:: design/rx_agc.rst
.. include:: design/ddc.rst
.. include:: design/rx_ctl.rst
