Release notes
=============

Release 1.3.1
-------------

Release 1.3.1 mends five faults found at the top level in release 1.3, and
the faults of the same kinds that the mends turned up. It adds no feature.
Each fault has its row in ``doc/design_review.rst`` (rows V1 to V8) with
the test that fails on release 1.3 and passes now. The design was laid
out again, and the figures are in ``doc/results.rst`` and
``doc/layout.rst``.

- A cluster device that denied the PST_ON request at the end of a
  power-up, a SLEEP or OFF exit or a warm reset was never asked again, and
  a later power-down of the cluster waited for ever. The P-Channel
  controller now asks again at the next microsecond tick for as long as
  the device denies, and the LPI timer runs across the retries.
- A power-up request that met the first cycle of SAVE cut the retention
  save pulse to one cycle. SAVE now runs to its end before the unwind.
  A power-down with SRAM_OFF that was unwound from SAVE returned to NORMAL
  with its SRAMs switched off and no reset. The SRAM pins now go to
  SRAM_OFF at POWEROFF, from which no unwind is possible.
- A brownout pulse that fell between two ``ref_clk`` edges reset the chip
  but left RST_CAUSE at the earlier cause. Brownout is now caught
  asynchronously in the POR-only domain, as the watchdog and debug pins
  are, so every brownout that resets the chip is logged.
- Four signals reached a synchronizer in another clock from combinational
  logic: the device wake level of shp_lpi, the cold and warm reset levels
  of shp_rst, and the domain clock-stop request into the slices, which the
  top ORs with the IDLE stop. Each now leaves a flop. ``make lint`` runs a
  structural check that every synchronizer input comes from a flop, a
  top-level input or a constant, with each exception written down with its
  reason. Device wake reaches the always-on side one ``sys_clk`` cycle
  later, and the clock stop and restart reach the slices one cycle later.
- The constraints bounded the RO divider bus into the pre-divider's
  synchronizer by one PLL period, which let its bits arrive over three RO
  periods apart, so a change could pass through a divider of 1 or 2. The
  bus is now bounded at 500 ps, below one RO period at 1.5 GHz, and the
  pre-divider refuses any divider below 4. Its divide-by-1 bypass could no
  longer be reached and was removed, so the pre-divided clock comes
  straight from the divider flop. Mutant row 25 stood on a line of that
  bypass and left the table with it.
- Synthesis of the whole design put the clock monitor's count scaling
  17 ps short of sys_clk. The count is now scaled by four 3-bit partial
  products with a carry-save sum, at the same latency.
- The specification gains the domain and clock slice tables, and corrects
  the boot cycle of the new trim, the whole-word refusal of FAILOVER_DIV
  and RO_DIV and the refusal of ``PADDR[1:0]``.

Release 1.3
-----------

Release 1.3 adds activity-based power capping per cluster to release 1.2,
fixes what a review of release 1.2 found, and makes room in CI for the
features still to come. Each capping change has its row in
``doc/design_review.rst`` (rows P1 to P8). The figures are in
``doc/results.rst`` and the known issues in ``doc/known_issues.rst``.

- Activity-based power capping per cluster (``shp_pcap`` with its ports,
  two estimate pipelines and the request, capture and timeout cell that it
  now shares with the monitor ports of ``shp_avs``), specified in
  ``doc/interface.rst``. The COMPUTE slices take each cluster's cap level
  through a synchronizer and two equal samples and run the deepest of the
  throttle, the droop level and the cap level, and a droop release ends at
  the cap level. The stretching flag means a droop level deeper than the cap
  level taken. The meters of CL0_CORE and CL7_CORE judge a capped clock
  against the cap pattern's rate and mask only the windows around a level
  change. The registers PCAP_CTRL, PCAP_ERR, PCAP_ENERGY, PCAP_BUDGET,
  PCAP_STAT and PCAP_EST, lock group 6 and interrupt cause 12 are in the
  register map and the C header, and ``act_req_o``, ``act_ack_i`` and
  ``act_cnt_i`` are at the top. Its tests are ``pcap.list`` (30 tests and
  a random mix with capping on two seeds), the unit testbenches ``pcap``
  and ``pcapformal``, the cap cases of the ``clkdiv``, ``clkgen`` and
  ``clkmon`` unit testbenches and the register unit testbench, the proofs
  of ``formal/pcap`` and the slice harness with the cap level free, cover
  points, six mutant rows and ``make test-pcap-idle`` (outside CI).
- The release from cap level 1 is predicted with the factor 8/7, because
  level 0 removes no edge. The factor of the plan, 64/63, let the level
  move between 0 and 1 with a budget just below the level 0 estimate (row
  P8, found in verification).
- Synthesis found the clock monitor's limit scaling 21 ps short of sys_clk
  with the cap factor in it. The scaled limits are now held as a sum and a
  carry and added in the next stage, with the same stage count.
- The one-hot checks of the mux gate and clock OR cell wrappers start at
  the first reset of their inputs, as every other check of the design does,
  instead of after time 0. The cells take the reset of each input's driver
  for the check alone, and their logic and netlist are unchanged. The nine
  random-start runs of seed 4 in the simulator pass and have left the
  known issues.
- ``random_overtake`` steers its overtaking requests, the second overtake
  and the one after a deny from the domain pins, with the rest of the run
  as random as before, so every seed reaches its three cases. Seeds 31,
  32, 34, 37 and 38 pass in both simulators, and the test follows
  ``RN_OPS`` (60 operations in ``make test-full``).
- A detector pulse while the droop threshold moves is specified as a droop
  like any other, caught, counted while NORMAL and stretched, and
  ``droop_threshold_skew`` lands one at a threshold change in a COMPUTE
  raise.
- ``mode_off_bootrom_off`` enters system OFF with BOOTROM powered down and
  checks the exit order of review row 3.
- CI: the top-level Verilator model and the clkgen, clkdiv, clkmon and rst
  unit models are compiled at -O1, the clkgen unit testbench runs under
  Verilator only in CI (in both simulators in ``make test-full``), and
  ``pd_rush_lower`` runs once, as ``review_11_rush_lower``, which is the
  same test. No check left CI.
- The README is short. The results, the known issues and these notes moved
  into ``doc/``, and every row of ``doc/design_review.rst`` names its test.

Release 1.2
-----------

Release 1.2 adds droop-triggered clock stretching to release 1.1 and fixes
the faults that a review of release 1.1 found. Each change has its row in
``doc/design_review.rst`` (rows V1 to V6 and D1 to D6) or in
``doc/test_plan.rst``. Every target of the specification is met at sys_clk
450 MHz with droop disabled, with every detector enabled and idle (the
target list), and with droops in the droop tests. ``make synth``, ``make
gate`` and ``make pnr`` pass on the same RTL as CI, and ``make test-full``
was not run. The figures are in ``doc/results.rst`` and the known issues in
``doc/known_issues.rst``.

- Droop-triggered clock stretching (``shp_droop``, a stretch block and a
  switch hold in each COMPUTE slice, and the lowest COMPUTE code from the
  DVFS unit), specified in ``doc/interface.rst``, with the droop registers,
  lock group 5 and interrupt cause 11 in the register map and the C header,
  and the detector ports ``droop_i``, ``droop_en_o`` and ``droop_thresh_o``
  at the top. Its tests are ``droop.list`` (17 tests and a random mix with
  droops), the unit testbench ``droop``, the droop cases of the ``clkdiv``
  and ``clkgen`` unit testbenches, the proofs of the removed-edge, release
  and switch-window properties on the slice harness, cover points, and six
  mutant rows.
- Under the AVS lock firmware can clear an AVS_CTRL EN bit and restart a
  loop that a regulator timeout stopped, by writing the value it holds
  (``avs_lock_restart``).
- A power-up held in RESET by a negative trim ends in FAULT with
  PD_ERR.TRIM when a trim step of its rail times out, instead of waiting
  with no bound (``avs_hold_vreg_fault``). A cancelled power-down that
  unwinds through RESET no longer waits for a negative trim.
- The DVFS rail controller is split into the rail sequence and modules for
  the regulator step, the PLL pair, the slice park and return, and the
  voltage-order check. Its behaviour is unchanged.
- The reset-release hold of every domain and the trim fault are decoded in
  ``shp_avs`` instead of the top, which only connects. The register block
  moves its refusal checks and its mode hold into modules of their own.
- ``random_overtake`` seeds 31 and 32 run again.

Release 1.1
-----------

Release 1.1 adds adaptive voltage scaling to release 1.0. Each change has
its row in ``doc/design_review.rst`` or in ``doc/test_plan.rst``.

- Adaptive voltage scaling (``shp_avs``, with trim steps in the DVFS rail
  controllers and the reset hold in the domain controllers), specified in
  ``doc/interface.rst``, reviewed in ``doc/design_review.rst`` (rows A1 to
  A5), with the AVS registers, their lock group and interrupt cause in the
  register map and the C header, and the monitor ports ``cpm_req_o``,
  ``cpm_ack_i`` and ``cpm_code_i`` at the top. Its tests are the lists
  ``avs.list`` and ``avs_rules.list``, the unit testbench ``avs``, the proof
  harness ``formal/avs`` with its simulation twin ``avsformal``, 20 cover
  points and three mutant rows.
- The random-start set runs seeds 1 and 2 under Verilator and 3 and 4 in
  the simulator in CI, where it ran all four in both. Each simulator draws
  its own start state from a seed, so every run was already a start state
  of its own. ``make test-full`` still runs all four seeds in both.
- The meter tests judge the absence of a failure over two windows, the
  fewest in which a range failure can show, and the window that is ten
  times too long is ten times the shortest window. The clock generator's
  unit testbench compiles its model as the top-level build does.
- Each divider value goes out with a tag that the divider echoes with the
  value it took, so a slice reads idle only once the divider runs the
  programmed value, at any ratio of its clock to sys_clk.
- A SYS_MODE event ends the firmware-request hold of a mode entry only once
  the busy level of the new entry has had eight cycles to cross, so the
  event of an earlier transition cannot end it early.
- The refusal arm of an OFF entry, which could never run, is removed and an
  assertion stands in its place.
- The APB master of the testbench waits on plain clock edges, which ends
  the stall of the meet list under Verilator.
- The mode model predicts the OFF exit and checks where an aborted entry
  stopped, and the random test checks domains overtaken any number of times
  and after a deny against the cancel rules.
- New top-level tests of resets in mid-traffic and of the first access
  after each reset (``reset.list``) and of the corner cases that release
  1.0 left unhit (``corner.list``). Four cover points that were wrong were
  corrected.
- The voltage-order check of a DVFS rail takes the code of an entry that
  shares the running PLL configuration. A hot shutdown after a system OFF
  cycle had failed it on the SOC rail, where the warning lowers SOC without
  a relock, as the specification allows (``corner_hot_after_off``). The
  design is unchanged.
- The checks of a module on one clock and reset share one reset-seen flag,
  declared by ``SHP_ASSERT_DOMAIN``, instead of one flag and process each.
  Every check starts and is disabled as before.
- ``random_overtake`` runs seeds 34, 37 and 38. Seeds 34 and 38 overtake
  domains once, twice and after a deny in both simulators, and seed 37 does
  so under Verilator (see ``doc/known_issues.rst``). A metered source stop of the
  random test runs its meter on a short window and a sensor ramp settles
  for 32 samples.

Release 1.0
-----------

Release 1.0 was the first release of the block. It had every feature of the
README but adaptive voltage scaling and droop-triggered clock stretching,
and no known data corruption or hang. Every target of the specification
was met at sys_clk 450 MHz, and ``make synth``, ``make pnr`` and ``make
gate`` passed on the same RTL as CI. Its synthesis and layout figures are
given beside those of the later releases in ``doc/results.rst``.
