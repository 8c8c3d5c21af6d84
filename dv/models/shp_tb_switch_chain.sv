// Power switch chains of every domain, trickle and main stage, with programmable ack delays.
`timescale 1ns / 1ps

module shp_tb_switch_chain
  import shp_pkg::*;
(
  input  dom_vec_t trickle_en_i,
  output dom_vec_t trickle_ack_o,
  input  dom_vec_t main_en_i,
  output dom_vec_t main_ack_o
);

  // PROTOCOL ERRORS
  int unsigned violations = 0;

  initial begin
    trickle_ack_o = '0;
    main_ack_o    = '0;
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom

    // The ack follows its enable after the stage's delay; a stage set to no-ack keeps it low.
    // Each edge carries a sequence number so that a late edge of a withdrawn enable is dropped.
    int unsigned trickle_seq = 0;
    int unsigned main_seq = 0;

    always @(trickle_en_i[d]) begin
      trickle_seq++;
      if (trickle_en_i[d] === 1'b1 && shp_tb_pkg::sw_trickle_no_ack[d]) begin
        trickle_ack_o[d] = 1'b0;
      end else begin
        fork
          follow_trickle(trickle_seq, trickle_en_i[d] === 1'b1);
        join_none
      end
    end

    always @(main_en_i[d]) begin
      main_seq++;
      if (main_en_i[d] === 1'b1 && shp_tb_pkg::sw_main_no_ack[d]) begin
        main_ack_o[d] = 1'b0;
      end else begin
        fork
          follow_main(main_seq, main_en_i[d] === 1'b1);
        join_none
      end
    end

    function automatic int unsigned delay_ns(bit level, int unsigned close_ns);
      if (level || shp_tb_pkg::sw_open_delay_ns[d] < 0) return close_ns;
      return shp_tb_pkg::sw_open_delay_ns[d];
    endfunction

    task automatic follow_trickle(int unsigned seq, bit level);
      #(delay_ns(level, shp_tb_pkg::sw_trickle_delay_ns[d]) * 1ns);
      if (seq == trickle_seq) trickle_ack_o[d] = level;
    endtask

    task automatic follow_main(int unsigned seq, bit level);
      #(delay_ns(level, shp_tb_pkg::sw_main_delay_ns[d]) * 1ns);
      if (seq == main_seq) main_ack_o[d] = level;
    endtask

    // Main stage closes only on a powered trickle stage, and opens before it
    always @(posedge main_en_i[d]) begin
      if (shp_tb_pkg::models_armed && trickle_en_i[d] !== 1'b1) begin
        violations++;
        shp_tb_pkg::fail($sformatf("switch %0d: main enable raised with the trickle stage off", d));
      end
    end

    always @(negedge trickle_en_i[d]) begin
      if (shp_tb_pkg::models_armed && main_en_i[d] === 1'b1) begin
        violations++;
        shp_tb_pkg::fail($sformatf("switch %0d: trickle enable dropped with the main stage on", d));
      end
    end

  end

endmodule
