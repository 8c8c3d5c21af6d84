Layout
======

We lay out the whole design as one block for ASAP7 with the stock
OpenROAD flow scripts, starting from the synthesized netlist. The design is
about 133,500 cells after synthesis, above the 40,000 at which a reduced
size or a unit-by-unit layout would be allowed, and the router completes it
whole, so no reduced or per-unit layout is made.

``make pnr`` runs four steps. Synthesis first removes the results of the
last run. The flow needs the new netlist, but the report and equivalence
run even if a step before them failed, so that a missing result is
reported, and the target fails if any step fails.

1. Synthesis with ``syn/shp_prcm.sdc``, as ``make synth`` runs it, with two
   additions: every register keeps its polarity, and the intermediate
   stages and an RTL reference are written for equivalence. The netlist is
   left in ``build/pnr/synth/shp_prcm_top.v`` for gate-level tests.
2. The flow, from floorplan to the final report, with ``syn/pnr/config.mk``
   and ``syn/pnr/shp_prcm_pnr.sdc`` (``make pnr-flow``). It works in
   ``build/pnr/flow``, and the routed netlist is
   ``results/asap7/shp_prcm_top/base/6_final.v`` there.
3. ``scripts/pnr_report.py`` prints the figures below (``make pnr-report``).
   It fails on an unrouted net, a router DRC violation or a negative setup
   or hold slack at either corner, and also when a report or one of its
   figures is missing.
4. Equivalence of the routed netlist with the RTL reference (``make
   equiv``). Only a proof passes. A run that ends undecided, or that runs
   out of its wall-clock budget, fails.

The commands of the tools themselves are in ``tools/``, which also lists
their versions.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Library
     - ASAP7 7.5-track RVT cells, NLDM
   * - Corners
     - WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), both timed for
       setup and hold at every step
   * - Core utilisation
     - 50 %, aspect ratio 1, placement density 0.62
   * - Hierarchy
     - kept for the cell wrappers, whose pins the constraints name
   * - Hold repair margin
     - 10 ps

Clocks and constraints
----------------------

The layout reads the synthesis constraints unchanged, so the clocks are
those of synthesis: sys_clk and each PLL at 450 MHz (2222 ps), ref_clk at
100 MHz, the RO at 1.5 GHz on the pre-divider only and at a quarter of that
behind it, one generated clock per slice at its mux output (timed at its
rail's PLL) and one per slice output with the divider at 1. Every input
and output port has a separate minimum and maximum delay, with the maximum
at 30 % of its clock period (200 ps on the asynchronous inputs) and the
minimum at 0. The generated clock
outputs (gen_clk_o) carry clocks and take no port delay. The path into
each first synchronizer stage is bounded at one PLL period (2222 ps),
and the divider bus into the RO pre-divider at 500 ps, below one RO
period at 1.5 GHz, so that the bits of a quasi-static bus reach the
stage within one period of the clock that samples them.

``syn/pnr/shp_prcm_pnr.sdc`` sources the synthesis constraints and adds
three groups of lines. None of them relaxes a clock.

- The layout keeps each wrapper as a module, and its timer does not act on
  a ``set_sense`` at a pin of a module. The source clocks are stopped again
  at the leaf cell that drives each mux output, so that slice logic is timed
  on its slice clock alone, as in synthesis. Without this line every slice
  register was also timed against all six source clocks.
- The layout gives each instance of a kept module a module name of its own,
  so the filter on the module name in the synthesis constraints finds one
  reset synchronizer out of 70. The cut into the reset input of the other
  69 is made again. Without it, the release of the always-on reset into the
  RO pre-divider's synchronizer was timed as a recovery check of 5 ps
  between ref_clk and ro_clk, which have no common period.
- Each crossing that synthesis bounds with ``set_max_delay`` keeps its
  setup bound, and its hold check is cut, because the two clocks have no
  phase relation and the first synchronizer stage samples at any phase.
  This covers the first synchronizer stages, the held data of the
  request/acknowledge wrapper, the Gray codes, the meter settings and the
  meter results. Hold within each clock, and across every other path, is
  checked and repaired.

Results
-------

These are the layout figures of the release, and the other documents
point here. They come from one whole ``make pnr`` on the RTL of release
1.3.1, read by ``scripts/pnr_report.py`` from the flow's reports. Slacks
are in picoseconds, after detailed routing and extraction.

.. list-table::
   :header-rows: 1

   * - Figure
     - WC
     - BC
   * - Worst setup slack
     - 145.0
     - 425.5
   * - Worst hold slack
     - 28.8
     - 19.0
   * - Endpoints failing setup or hold
     - 0
     - 0

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, without fill, decap and tap cells
     - 152,532 (133,504 after synthesis)
   * - Registers, after synthesis
     - 31,426
   * - Fill, decap and tap cells
     - 168,523
   * - Cell area
     - 23,202 um2
   * - Core utilisation
     - 55 %
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist with the RTL
     - proved

The divider bus into the RO pre-divider meets its 500 ps bound: at WC the
latest of its bits arrives after 134 ps, with 330 ps of slack, and at BC
after 61 ps. Hold repair added 6,233 buffers after clock tree synthesis and
457 after global routing. The whole ``make pnr`` took about 18 minutes on
the shared eight-core build machine with four threads, beside a top-level
test run, of which the flow took 3 minutes and equivalence half a minute.

Equivalence
-----------

The routed netlist (``6_final.v``, without fill and tap cells) is proved
equal to a reference written from the RTL by synthesis, with the stages of
that synthesis as hints. The proof covers the whole design at once.

- The design has seven clock inputs (ref_clk_i, sys_clk_i, ro_clk_i and
  the four PLL inputs), and every one is listed. With several clocks the
  check of glitches and crossings is switched off, so the proof says
  nothing about pulses on clocks and resets. Glitch freedom of the muxes
  rests on the formal proofs and the tests.
- Registers are matched freely, not one to one, and the reference may
  power up in whatever state serves.
- The reference has x where an index can pass the end of an array. The
  proof is made with the netlist held to every value that x can take.

The wall-clock budget is 50 minutes, and a run that reaches it without a
proof fails.

Not met or not run
------------------

Every release criterion of the layout is met by one whole ``make pnr`` on
the RTL of this release.

The following limits apply to the figures.

- The timer finds no path from each slice clock's PLL to its mux output,
  because the source clocks are stopped at the same pin, so the slice
  clocks are timed from their mux outputs. No timed path joins two slice
  clocks. Paths between a slice clock and another clock are crossings.
  Their setup is bounded with the clock latency ignored, but the removal
  checks of the release into the 32 output reset synchronizers, which
  synthesis leaves timed, are computed without the latency from the PLL
  input to the mux (worst removal slack 43 ps).
- Clock latency is taken as propagated for every clock after the tree. The
  PLL and reference inputs are ideal at the port, and the chip clock tree
  that returns SYS as sys_clk is not modelled.
- The RO pre-divider is timed at 1.5 GHz and the slices at the PLL rate of
  450 MHz. A pre-divided RO above 375 MHz is outside the timed conditions,
  as in synthesis.
- No DRC deck beyond the router's own is run, and no LVS. The GDS is merged
  by the flow and not checked further.
- Gate-level simulation of the synthesized or routed netlist is not part of
  this target.
