Receive chain
=============

Every path has a receive chain, ``dr_rx_path``, when ``CFG.rx_chains`` is 1.
It takes the path's ADC at two complex samples per cycle, sets the ADC
attenuator, compensates the attenuation digitally and delivers up to four
carriers as AXI4-Stream masters at 30.72, 61.44 or 122.88 MS/s. It shares
only the clock, the TDD timer and the register file with the transmit side.

.. code-block:: text

   adc_data --> dr_rx_agc --------------> dr_ddc --> m_axis_rx x4
   adc_valid    block meter, attack,      NCOs, mixers, x3 and half-band
   adc_overrange release, compensation    decimators, gain, FIFOs
                   |
                   +--> rx_atten

Receive settings
----------------

Each path has one ``dr_rx_cfg_t`` of receive settings, written through its
receive register page, shadowed and committed with the rest of the
configuration. The committed settings of a path take effect at that path's
receive switch point, which the TDD timer marks (see "Receive window and
switch point" below), together with the committed window table.

.. list-table:: ``dr_rx_cfg_t``
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Meaning
   * - ``enable``
     - The path's receive chain runs. While it is low every carrier is
       disabled and the attenuator code is held
   * - ``timing``
     - ``dr_rx_timing_t``: ``continuous``, ``guard_tx_rx``,
       ``guard_rx_tx`` and the signed ``offset`` from DAC time to ADC time
   * - ``ddc``
     - ``dr_ddc_cfg_t``, the same fields as the DUC's carrier settings
       (``enable``, ``rate``, ``gain`` and ``nco_step`` per carrier, and the
       NCO phase load from another path)
   * - ``agc``
     - ``dr_agc_cfg_t``, see "Receive gain control"

Unit interfaces
---------------

.. list-table:: ``dr_rx_path`` ports
   :header-rows: 1
   :widths: 24 6 30 40

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - logic
     - Clock and active-low asynchronous reset
   * - ``cfg``
     - in
     - ``dr_rx_cfg_t``
     - The committed receive settings of the path, stable in every cycle in
       which ``rx_switch`` is high
   * - ``rx_switch``
     - in
     - logic
     - The path's receive switch point, where ``cfg`` becomes active
   * - ``side``
     - in
     - ``dr_rx_side_t``
     - Receive sideband of the ADC pair of the same cycle
   * - ``adc_data``
     - in
     - ``[1:0]`` ``dr_iq_t``
     - Two ADC samples, lane 0 is the earlier one
   * - ``adc_valid``, ``adc_overrange``
     - in
     - logic
     - As at the top-level ports
   * - ``rx_atten``
     - out
     - ``[5:0]``
     - Attenuator code, from a flop
   * - ``nco_sync_phase``, ``nco_phase``
     - in, out
     - ``[3:0][31:0]``
     - NCO phase load between paths, as in the DUC
   * - ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tdata``,
       ``m_axis_tuser``
     - out, in, out, out
     - ``[C-1:0]``, ``[C-1:0]``, ``[C-1:0][31:0]``, ``[C-1:0][1:0]``
     - One AXI4-Stream master per carrier
   * - ``events``
     - out
     - ``dr_rx_event_t``
     - One-cycle event pulses, counted in the receive register page
   * - ``status``
     - out
     - ``dr_rx_status_t``
     - Attenuator code and the overload status bit

``dr_rx_path`` holds the active copy of ``cfg``, loaded in the
``rx_switch`` cycle, and hands ``dr_rx_agc`` and ``dr_ddc`` their fields with
a ``commit`` pulse in the cycle their settings change. ``dr_rx_agc`` passes
``dr_ddc`` one ``dr_rx_pair_t`` per cycle: the compensated 22-bit samples
(ADC full scale stays at ``2^15``) with the receive sideband of the pair.
