// Reference model of a COMPUTE slice's edge removal, checked against every divided edge.
`timescale 1ns / 1ps

module shp_stretch_model
  import shp_pkg::*;
(
  input  logic                    clk_i,       // the slice's undivided clock
  input  logic                    rst_ni,      // asserted with the divider's reset
  input  logic                    out_i,       // divided and gated clock
  input  logic                    rst_safe_i,
  input  logic                    gated_i,
  input  logic [       DIV_W-1:0] div_i,       // running divider
  input  logic                    droop_i,
  input  logic                    en_i,
  input  logic [DROOP_HOLD_W-1:0] hold_i,
  input  logic [DROOP_STEP_W-1:0] step_i,
  input  logic [PCAP_LEVEL_W-1:0] cap_i,       // cap level before its synchronizer
  input  logic                    throttle_i,
  input  logic                    stop_i,      // stop request before its synchronizer
  input  logic                    hush_i,      // switch hush before its synchronizer
  input  logic                    stretch_i,   // the divider's stretching flag
  input  logic                    check_i,     // compare every decided edge with the model
  input  logic                    record_i,    // keep the decided edges for the testbench
  output int                      level_o,     // release level, 0 once it reaches the cap
  output int                      cap_o,       // cap level taken
  output bit                      stretch_o,   // release level deeper than the cap level
  output bit                      seen_o,      // the caught droop as the slice sees it
  output int                      passes_o,
  output int                      errors_o,    // edges and flags that differ from the model
  output int                      decided_o    // edges compared
);

  // The specification's rule, kept here as plain variables. Every input passes two flops of the
  // undivided clock as in the slice. The configuration is taken from two equal samples, the
  // droop is caught at once and cleared on an edge once the pin is low and the caught level has
  // been seen for a cycle. The cap level is taken from two equal samples like the
  // configuration. The pattern runs the deeper of the release and cap levels, and the release
  // ends once it is no deeper than the cap.
  typedef struct packed {
    logic                    en;
    logic [DROOP_HOLD_W-1:0] hold;
    logic [DROOP_STEP_W-1:0] step;
  } cfg_t;

  localparam cfg_t CfgReset = '{en: 1'b0, hold: DROOP_HOLD_RESET, step: DROOP_STEP_RESET};

  // MODEL STATE
  cfg_t    cfg_meta;
  cfg_t    cfg_sync;
  cfg_t    cfg_prev;
  cfg_t    cfg;
  bit      thr_meta;
  bit      thr;
  bit      stop_meta;
  bit      stop;
  bit      hush_meta;
  bit      hush;
  bit      held;
  bit      held_meta;
  bit      seen;
  bit      clear;
  bit      gated_before;
  int      level;         // 0 none, 7 deepest
  int      count;         // edges still to run at the level
  int      passes;        // edges passed since the last removal
  bit      quiet;
  int      cap_meta;
  int      cap_sync;
  int      cap_prev;
  int      cap;           // taken

  // RESULTS
  // Every decided edge is kept with its time, the level it ran at and what the clock did, while
  // the testbench records.
  int      mismatches;
  int      flag_errors;
  int      decided;
  realtime edge_time[$];
  bit      edge_passed[$];
  int      edge_level[$];

  realtime rise_time;
  bit      pending;
  bit      pending_remove;
  int      pending_level;
  realtime pending_time;

  function automatic bit removes(int lvl, int passed, bit deep);
    if (quiet) return 1'b0;
    if (deep && passed >= 1) return 1'b1;
    return lvl != 0 && passed >= 8 - lvl;
  endfunction

  task automatic clear_results();
    edge_time.delete();
    edge_passed.delete();
    edge_level.delete();
  endtask

  initial begin
    mismatches  = 0;
    flag_errors = 0;
    decided     = 0;
  end

  assign level_o   = level;
  assign cap_o     = cap;
  assign stretch_o = level > cap;
  assign seen_o    = seen;
  assign passes_o  = passes;
  assign errors_o  = mismatches + flag_errors;
  assign decided_o = decided;

  always @(posedge droop_i) held = 1'b1;

  always @(posedge out_i) rise_time = $realtime;

  // The slice's clocks may not run while its reset is asserted, so the model also starts from
  // its reset state at time 0.
  task automatic reset_state();
    cfg_meta     = CfgReset;
    cfg_sync     = CfgReset;
    cfg_prev     = CfgReset;
    cfg          = CfgReset;
    thr_meta     = 1'b0;
    thr          = 1'b0;
    stop_meta    = 1'b1;
    stop         = 1'b1;
    hush_meta    = 1'b0;
    hush         = 1'b0;
    held         = droop_i === 1'b1;
    held_meta    = 1'b0;
    seen         = 1'b0;
    clear        = 1'b1;
    level        = 0;
    count        = 0;
    passes       = 1;
    quiet        = 1'b0;
    cap_meta     = 0;
    cap_sync     = 0;
    cap_prev     = 0;
    cap          = 0;
    pending      = 1'b0;
    gated_before = 1'b1;
  endtask

  initial reset_state();

  // CONTEXT OF THE LAST DECISION
  bit             ctx_attack;
  bit             ctx_lighter;
  int             ctx_cap_next;
  int             ctx_step_len;
  int             ctx_hold;
  bit             ctx_remove;
  bit             ctx_stop;
  bit             ctx_hush;
  int             before_level;
  int             before_count;
  int             before_passes;
  bit             before_quiet;
  logic [DIV_W-1:0] pending_div;

  // Release level: an edge at each level, and STEP edges at each lighter one. Then the pattern.
  task automatic advance(input bit slot);
    if (ctx_attack) begin
      level = 7;
      count = ctx_hold;
    end else if (level <= ctx_cap_next) begin
      level = 0;
    end else if (ctx_lighter) begin
      level--;
      count = slot ? ctx_step_len - 1 : ctx_step_len;
    end else if (level != 0 && slot) begin
      count--;
      if (count == 0) begin
        level--;
        count = ctx_step_len;
      end
    end

    if (ctx_stop) begin
      passes = 0;
    end else if (slot) begin
      if (ctx_remove) passes = 0;
      else if (quiet) passes = 1;
      else if (passes < 7) passes++;
    end
    quiet = ctx_hush || (quiet && !slot && !ctx_stop);
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
    end else begin
      bit   slot;
      bit   attack;
      bit   lighter;
      bit   remove;
      int   run;
      int   cap_next;
      int   step_len;
      bit   clear_before;
      cfg_t cfg_next;

      // Decision for the edge that rises now, from the state after the previous edge. At divide 1
      // the first edge after a restart comes one edge later.
      if (div_i == DIV_W'(1)) slot = !stop && !gated_i && !gated_before;
      else slot = !stop && !gated_i && !rst_safe_i;
      gated_before = gated_i;
      // With a HOLD of 0 the edges after the droop already run one level lighter.
      attack = seen && cfg.en;
      lighter = level != 0 && count == 0;
      run = lighter ? level - 1 : level;
      if (cap > run) run = cap;
      remove = slot && removes(run, passes, thr || attack);
      if (slot) begin
        pending        = 1'b1;
        pending_remove = remove;
        pending_level  = attack ? 7 : run;
        pending_time   = $realtime;
      end

      // The cap level taken at this edge already decides the next one
      cap_next = (cap_sync == cap_prev) ? cap_sync : cap;

      // The release level and the pattern move with the decision. Their state before it is kept,
      // because an edge on which the divider changes to 1 rises on no output, which the model
      // sees only half a period later.
      step_len       = (cfg.step < DROOP_STEP_MIN) ? int'(DROOP_STEP_MIN) : int'(cfg.step);
      ctx_attack     = attack;
      ctx_lighter    = lighter;
      ctx_cap_next   = cap_next;
      ctx_step_len   = step_len;
      ctx_hold       = int'(cfg.hold);
      ctx_remove     = remove;
      ctx_stop       = stop;
      ctx_hush       = hush;
      before_level   = level;
      before_count   = count;
      before_passes  = passes;
      before_quiet   = quiet;
      pending_div    = div_i;
      advance(slot);

      // Synchronizers, the catcher and the two-sample configuration
      cfg_next     = (cfg_sync == cfg_prev) ? cfg_sync : cfg;
      cfg_prev     = cfg_sync;
      cfg_sync     = cfg_meta;
      cfg_meta     = '{en: en_i, hold: hold_i, step: step_i};
      cfg          = cfg_next;
      cap          = cap_next;
      cap_prev     = cap_sync;
      cap_sync     = cap_meta;
      cap_meta     = int'(cap_i);
      thr          = thr_meta;
      thr_meta     = throttle_i;
      stop         = stop_meta;
      stop_meta    = stop_i;
      hush         = hush_meta;
      hush_meta    = hush_i;
      clear_before = clear;
      clear        = seen;
      seen         = held_meta;
      held_meta    = held;
      if (droop_i) held = 1'b1;
      else if (clear_before) held = 1'b0;
    end
  end

  // The rise of a passed edge is at the rising edge of the undivided clock, so it is looked for
  // half a period later.
  always @(negedge clk_i) begin
    // The reload that enters divide 1 cancels its own edge, so that decision is taken back
    if (pending && div_i == DIV_W'(1) && pending_div != DIV_W'(1)) begin
      pending = 1'b0;
      level   = before_level;
      count   = before_count;
      passes  = before_passes;
      quiet   = before_quiet;
      ctx_remove = 1'b0;
      advance(1'b0);
    end
    if (check_i && rst_ni && stretch_i !== (level > cap)) begin
      flag_errors++;
      if (flag_errors <= 10) begin
        $error("%m: stretching flag %0b at %0.3f ns, the model runs level %0d under cap %0d",
               stretch_i, $realtime, level, cap);
      end
    end
    if (pending) begin
      bit passed;
      pending = 1'b0;
      passed  = rise_time > pending_time - 0.005 && rise_time < pending_time + 0.005;
      if (record_i) begin
        edge_time.push_back(pending_time);
        edge_passed.push_back(passed);
        edge_level.push_back(pending_level);
      end
      if (check_i) begin
        decided++;
        if (passed == pending_remove) begin
          mismatches++;
          if (mismatches <= 10) begin
            $error("%m: edge at %0.3f ns %s, the model %s it (level %0d)", pending_time,
                   passed ? "passed" : "was removed", pending_remove ? "removes" : "passes",
                   pending_level);
          end
        end
      end
    end
  end

endmodule
