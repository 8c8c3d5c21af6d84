Thermal monitor (shp_therm)
===========================

The thermal monitor reads eight temperature sensors, keeps a filtered value
and a warn and crit state per sensor, caps the OPP of the rails that a hot
sensor maps to, throttles the COMPUTE clocks on a crit and starts a hot
shutdown. Everything runs on sys_clk and is reset by ``core_rst_ni``. Sensor
codes are unsigned 12-bit values and every comparison is unsigned.

Channel pipeline
----------------

Edge E0 is the sys_clk edge that samples ``tsens_valid_i[s] = 1`` together
with ``tsens_code_i[s]``.

.. list-table::
   :header-rows: 1

   * - edge
     - stage
     - registered at that edge
   * - E0
     - capture
     - the raw code and a valid bit
   * - E1
     - range check and filter update
     - range result, new filtered value, raw code against crit and against
       the crit clear level
   * - E2
     - trip compare
     - warn, crit and fault state, ``throttle_o``, ``hot_shutdown_o``,
       ``therm_rst_o``, event pulses
   * - E3
     - policy
     - ``cap_o``

``throttle_o`` is therefore 1 after E2, two sys_clk cycles after the
sampling edge. That leaves 14 of the 16 cycles of the crit budget to
shp_clkgen's synchronizer and gate on the undivided source.

Range and staleness
-------------------

A sample is in range when ``cfg_i.range_lo <= code <= cfg_i.range_hi``. A
sample out of range sets the sensor's range fault and is dropped: it does not
enter the filter and changes no trip state. The next sample in range clears
the range fault.

A counter per sensor counts ``us_tick_i`` pulses since the last valid sample
(in range or not). When it reaches ``cfg_i.stale_us`` the sensor is stale.
The next valid sample clears the stale state and restarts the counter. The
stale state therefore begins between ``stale_us - 1`` and ``stale_us``
microseconds after the last sample. ``stale_us = 0`` turns the check off.
The counter starts at reset, so a sensor that never reports becomes stale.

``stat_o.fault[s]`` is the range fault or the stale state. While a sensor is
faulty its warn and crit states and filtered value hold their last values.

Filter
------

The filter is first order with a power-of-two weight, with
``k = cfg_i.filter_shift`` (0..3):

``y = y + floor((x - y) / 2**k)``

where ``x`` is the in-range sample and the difference is a 13-bit signed
value shifted arithmetically. ``k = 0`` passes the sample. The first
in-range sample after reset loads ``y = x``. Because of the floor, a rising
input settles up to ``2**k - 1`` below a steady code and a falling input
settles on it. ``stat_o.temp[s]`` is ``y``.

Warn and crit with hysteresis
-----------------------------

Each sensor has ``cfg_i.trip[s] = {warn, crit, hyst}``. The clear level of a
trip is ``warn - hyst`` (and ``crit - hyst``), or 0 when ``hyst`` is larger
than the trip point, in which case the trip never clears. The clear levels
are registered from the configuration, so a new trip setting is used one
cycle after it is written. Only in-range samples update the state, at E2.

- warn is set when ``y >= warn`` and cleared when ``y < warn - hyst``.
- crit is set when ``x >= crit`` or ``y >= crit``, and cleared when both
  ``x < crit - hyst`` and ``y < crit - hyst``.
- otherwise each state holds.

Crit is taken on the raw sample as well as the filtered value, so that the
filter never delays a crit beyond the 16-cycle budget. One in-range sample
at or above crit is enough to start a hot shutdown.

``stat_o.warn_evt``, ``stat_o.crit_evt`` and
``stat_o.fault_evt`` are one-cycle pulses when any sensor's bit rises.

Cap policy
----------

A sensor is hot when its warn, crit or fault bit is set. ``cap_o[r]`` is
``cfg_i.cap[r]`` when any hot sensor ``s`` has ``cfg_i.map[s][r] = 1``, and 7
(no cap) otherwise. The cap is released when the last mapped sensor clears
with its hysteresis and its fault.

Throttle and hot shutdown
-------------------------

.. list-table::
   :header-rows: 1

   * - output
     - behaviour
   * - ``throttle_o``
     - level, 1 while any sensor is in crit
   * - ``hot_shutdown_o``
     - level, set with the first crit and held until ``core_rst_ni``
   * - ``therm_rst_o``
     - one sys_clk cycle, the cycle ``hot_shutdown_o`` rises
   * - ``cap_o[r]``
     - level, as above

Leaving hot shutdown needs the OFF mode of shp_aon_ctl, which is not built
yet. Until then only a cold reset ends it.
