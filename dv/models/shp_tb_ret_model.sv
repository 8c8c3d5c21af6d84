// Retention flops and SRAM contents of every domain, with their save and restore checks.
`timescale 1ns / 1ps

module shp_tb_ret_model
  import shp_pkg::*;
(
  input  dom_vec_t                   ret_save_i,
  input  dom_vec_t                   ret_restore_i,
  input  sram_pm_e [NUM_DOMAINS-1:0] sram_pm_i,
  input  dom_vec_t                   powered_i,       // main switch ack
  input  dom_vec_t                   iso_en_i,
  input  dom_vec_t                   rst_released_i   // every reset of the domain released
);

  import shp_tb_pkg::*;

  localparam logic [31:0] RESET_VALUE = 32'h0;

  // STATE PER DOMAIN
  logic [31:0] live[NUM_DOMAINS];          // retention flops as the domain logic sees them
  logic [31:0] shadow[NUM_DOMAINS];        // balloon latches on the retention supply
  bit          shadow_valid[NUM_DOMAINS];
  logic [31:0] sram[NUM_DOMAINS];
  bit          sram_valid[NUM_DOMAINS];
  int unsigned saves[NUM_DOMAINS];
  int unsigned restores[NUM_DOMAINS];
  realtime     save_time[NUM_DOMAINS];
  realtime     restore_time[NUM_DOMAINS];
  logic [31:0] saved_value[NUM_DOMAINS];      // flops taken by the last save pulse
  logic [31:0] restored_value[NUM_DOMAINS];   // flops given back by the last restore pulse
  int unsigned violations;

  initial begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      live[d]         = 'x;
      shadow[d]       = 'x;
      shadow_valid[d] = 1'b0;
      sram[d]         = 'x;
      sram_valid[d]   = 1'b0;
      save_time[d]    = -1.0;
      restore_time[d] = -1.0;
      saved_value[d]    = 'x;
      restored_value[d] = 'x;
    end
  end

  function automatic void flag(int d, string message);
    if (!models_armed) return;
    violations++;
    fail($sformatf("retention %s: %s", dom_name(d), message));
  endfunction

  // The domain logic writes its state; only a powered domain out of reset can
  function automatic bit write_state(int d, logic [31:0] flops, logic [31:0] memory);
    if (powered_i[d] !== 1'b1 || rst_released_i[d] !== 1'b1 || iso_en_i[d] !== 1'b0) return 1'b0;
    live[d]       = flops;
    sram[d]       = memory;
    sram_valid[d] = sram_pm_i[d] == SRAM_NORMAL;
    return 1'b1;
  endfunction

  function automatic void clear_counts(int d);
    saves[d]        = 0;
    restores[d]     = 0;
    save_time[d]    = -1.0;
    restore_time[d] = -1.0;
    saved_value[d]    = 'x;
    restored_value[d] = 'x;
  endfunction

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom

    // A domain reset clears the live flops; power loss leaves them unknown
    always @(negedge rst_released_i[d]) if (powered_i[d] === 1'b1) live[d] = RESET_VALUE;
    always @(posedge rst_released_i[d]) if (live[d] === 'x) live[d] = RESET_VALUE;

    always @(negedge powered_i[d]) begin
      live[d] = 'x;
      if (sram_pm_i[d] == SRAM_NORMAL) begin
        if (models_armed && sram_valid[d]) flag(d, "power removed with the SRAM pins at normal");
        sram_valid[d] = 1'b0;
      end
    end

    always @(sram_pm_i[d]) begin
      if (sram_pm_i[d] == SRAM_OFF) sram_valid[d] = 1'b0;
    end

    // SAVE: the domain must be powered, isolated, and its flops still hold their values
    always @(posedge ret_save_i[d]) begin
      saves[d]++;
      save_time[d] = $realtime;
      if (powered_i[d] !== 1'b1) flag(d, "save pulse on an unpowered domain");
      if (iso_en_i[d] !== 1'b1) flag(d, "save pulse without isolation");
      if (rst_released_i[d] !== 1'b1) flag(d, "save pulse after the reset asserted");
      shadow[d]       = live[d];
      shadow_valid[d] = 1'b1;
      saved_value[d]  = live[d];
    end

    // RESTORE: after the reset release, with power and a save to restore
    always @(posedge ret_restore_i[d]) begin
      restores[d]++;
      restore_time[d] = $realtime;
      if (powered_i[d] !== 1'b1) flag(d, "restore pulse on an unpowered domain");
      if (rst_released_i[d] !== 1'b1) flag(d, "restore pulse with the reset asserted");
      if (!shadow_valid[d]) flag(d, "restore pulse without a save");
      live[d]           = shadow[d];
      restored_value[d] = shadow[d];
      shadow_valid[d]   = 1'b0;
    end

  end

endmodule
