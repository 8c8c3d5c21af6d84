// Top-level tests that also run on the synthesized netlist: a short functional run and the unknown-start check.

// CLOCK VALUE WATCH
// Counts every change of a generated clock to or through X or Z while armed
bit          gt_clk_watch = 1'b0;
int unsigned gt_clk_unknown[NUM_CLOCKS];
int unsigned gt_clk_rises[NUM_CLOCKS];

for (genvar c = 0; c < NUM_CLOCKS; c++) begin : g_gt_clk_watch
  always @(gen_clk[c]) begin
    if (gt_clk_watch) begin
      if ($isunknown(gen_clk[c])) gt_clk_unknown[c]++;
      else if (gen_clk[c] === 1'b1) gt_clk_rises[c]++;
    end
  end
end

class gate_steps;

  // Every control output port group must read 0 or 1 only
  static function void check_known(string when);
    check(!$isunknown(sw_trickle_en), $sformatf("%s: sw_trickle_en_o = %b", when, sw_trickle_en));
    check(!$isunknown(sw_main_en), $sformatf("%s: sw_main_en_o = %b", when, sw_main_en));
    check(!$isunknown(iso_en), $sformatf("%s: iso_en_o = %b", when, iso_en));
    check(!$isunknown(ret_save), $sformatf("%s: ret_save_o = %b", when, ret_save));
    check(!$isunknown(ret_restore), $sformatf("%s: ret_restore_o = %b", when, ret_restore));
    check(!$isunknown(sram_pm), $sformatf("%s: sram_pm_o = %b", when, sram_pm));
    check(!$isunknown(rst_n), $sformatf("%s: rst_no = %b", when, rst_n));
    check(!$isunknown(qreqn), $sformatf("%s: qreqn_o = %b", when, qreqn));
    check(!$isunknown(preq), $sformatf("%s: preq_o = %b", when, preq));
    check(!$isunknown(pstate), $sformatf("%s: pstate_o = %b", when, pstate));
    check(!$isunknown(pll_en), $sformatf("%s: pll_en_o = %b", when, pll_en));
    check(!$isunknown(pll_cfg), $sformatf("%s: pll_cfg_o = %b", when, pll_cfg));
    check(!$isunknown(vreg_req), $sformatf("%s: vreg_req_o = %b", when, vreg_req));
    check(!$isunknown(vreg_code), $sformatf("%s: vreg_code_o = %b", when, vreg_code));
    check(!$isunknown(cpm_req), $sformatf("%s: cpm_req_o = %b", when, cpm_req));
    check(!$isunknown(droop_en), $sformatf("%s: droop_en_o = %b", when, droop_en));
    check(!$isunknown(droop_thresh), $sformatf("%s: droop_thresh_o = %h", when, droop_thresh));
    check(!$isunknown(act_req), $sformatf("%s: act_req_o = %b", when, act_req));
    check(!$isunknown(gen_clk), $sformatf("%s: gen_clk_o = %b", when, gen_clk));
    check(!$isunknown(otp_req), $sformatf("%s: otp_req_o = %b", when, otp_req));
    check(!$isunknown(ro_en), $sformatf("%s: ro_en_o = %b", when, ro_en));
    check(!$isunknown(ro_trim), $sformatf("%s: ro_trim_o = %b", when, ro_trim));
    check(!$isunknown(irq), $sformatf("%s: irq_o = %b", when, irq));
  endfunction

  // Each generated clock rises in the window and never passes through X or Z
  static task check_clocks_known(realtime window, string when);
    for (int c = 0; c < NUM_CLOCKS; c++) begin
      gt_clk_unknown[c] = 0;
      gt_clk_rises[c]   = 0;
    end
    gt_clk_watch = 1'b1;
    #(window);
    gt_clk_watch = 1'b0;
    for (int c = 0; c < NUM_CLOCKS; c++) begin
      check(gt_clk_unknown[c] == 0 && gt_clk_rises[c] >= 2,
            $sformatf("%s: gen_clk_o[%0d] made %0d rises and %0d changes to X or Z", when, c,
                      gt_clk_rises[c], gt_clk_unknown[c]));
    end
  endtask

endclass

// UNKNOWN START
// The design starts from X with a blank OTP. Every control output must be known while POR is
// held, once it is released, once the staged release ends with MGMT, and after boot.
task automatic test_gate_x_start();
  bit held_checked;
  tb_steps::set_watchdog(400_000);
  // The netlist run asks for unknown outputs before POR, which shows it has no start values
  if ($test$plusargs("EXPECT_X_START")) begin
    check($isunknown(rst_n) && $isunknown(iso_en), "rst_no and iso_en_o known before the first reset");
  end
  model.reset_cold();
  held_checked = 1'b0;
  fork
    begin
      @(negedge por_n);
      tb_steps::wait_ref(16);
      gate_steps::check_known("POR held");
      held_checked = 1'b1;
    end
  join_none
  tb_steps::power_on_reset();
  check(held_checked, "outputs not checked while POR was held");
  gate_steps::check_known("POR released");
  tb_steps::wait_mgmt_released();
  gate_steps::check_known("MGMT released");
  power_steps::wait_boot_done();
  void'(model.boot('0));
  power_steps::wait_targets(DOM_ALL, model.target);
  check(iso_en === '0 && rst_n === '1, "boot: not every domain is up");
  gate_steps::check_known("boot done");
  gate_steps::check_clocks_known(2us, "after boot");
  gate_steps::check_known("end");
endtask

// BOOT, RETENTION CYCLE AND CLOCK CHANGE
// Boot at 450 MHz, CL3 down and up with retention checked by the mode model, then NOC moved
// to PLL2/3 on the fly
task automatic test_gate_boot_ret_clk();
  string       what;
  dom_vec_t    mask;
  logic [31:0] value;
  tb_steps::set_watchdog(1_000_000);
  md_steps::boot();
  gate_steps::check_known("boot done");

  for (int d = 0; d < NUM_DOMAINS; d++) begin
    value = {8'(d), 24'hC3_A500 + 24'(d)};
    if (model.target[d]) begin
      check(u_ret.write_state(d, value, ~value), $sformatf("%s state not writable", dom_name(d)));
      md_model.write_state(d, value, ~value);
    end
  end
  what = "CL3 with retention";
  mask = dom_vec_t'(1 << 3);
  tb_steps::reg_write(REG_RET_EN, 32'(mask));
  model.ret_en[3] = 1'b1;
  md_steps::clear();
  power_steps::pd_set(mask);
  md_model.down_mask(mask, 1'b0);
  power_steps::wait_targets(mask, model.target);
  md_steps::check_domains({what, ": down"});
  md_steps::check_logs({what, ": down"});
  md_steps::check_retention({what, ": down"});
  check(u_ret.saves[3] == 1, "CL3 not saved");
  md_steps::clear();
  power_steps::pd_clr(mask);
  md_model.up_mask(mask);
  power_steps::wait_targets(mask, model.target);
  md_steps::check_domains({what, ": up"});
  md_steps::check_logs({what, ": up"});
  md_steps::check_retention({what, ": up"});
  check(u_ret.restores[3] == 1 && u_ret.live[3] === {8'd3, 24'hC3_A503}, "CL3 state not restored");
  md_steps::check_irq(what);

  clock_steps::ck_check_mhz(C_NOC, clock_steps::ck_expect(C_NOC, SRC_RO, 1), "NOC at boot");
  clock_steps::ck_switch(C_NOC, SRC_PLL2, 3, "NOC to PLL2/3");
  tb_steps::reg_read_check(REG_CLK_CFG0 + 4 * C_NOC, clock_steps::ck_cfg_word(SRC_PLL2, 3), 32'h0000_7F07);
  clock_steps::ck_check_mhz(C_NOC, clock_steps::ck_expect(C_NOC, SRC_PLL2, 3), "NOC on PLL2/3");
  clock_steps::ck_check_mhz(C_NOC_CFG, clock_steps::ck_expect(C_NOC_CFG, SRC_RO, 1), "NOC_CFG untouched");
  check(qdev_traffic[D_NOC] > 0, "NOC device made no traffic");
  gate_steps::check_known("end");
endtask

// DISPATCH
task automatic run_gate_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "gate_x_start":       fork test_gate_x_start(); join
    "gate_boot_ret_clk":  fork test_gate_boot_ret_clk(); join
    default: known = 1'b0;
  endcase
endtask
