// Free-running Gray counter in one clock, sampled as binary in another.
`include "shp_assert.svh"

module shp_gray_sync #(
  parameter int unsigned Width = 16
) (
  input  logic             src_clk_i,
  input  logic             src_rst_ni,
  input  logic             dst_clk_i,
  input  logic             dst_rst_ni,
  output logic [Width-1:0] dst_count_o
);

  logic [Width-1:0] bin_q;
  logic [Width-1:0] bin_next;
  logic [Width-1:0] gray_q;
  logic [Width-1:0] gray_sync;
  logic [Width-1:0] dst_bin;

  // SOURCE COUNTER
  assign bin_next = bin_q + Width'(1);

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      bin_q  <= '0;
      gray_q <= '0;
    end else begin
      bin_q  <= bin_next;
      gray_q <= bin_next ^ (bin_next >> 1);
    end
  end

  shp_sync_2ff #(
    .Width (Width)
  ) u_sync (
    .clk_i  (dst_clk_i),
    .rst_ni (dst_rst_ni),
    .d_i    (gray_q),
    .q_o    (gray_sync)
  );

  // GRAY TO BINARY
  always_comb begin
    dst_bin[Width-1] = gray_sync[Width-1];
    for (int i = int'(Width) - 2; i >= 0; i--) begin
      dst_bin[i] = dst_bin[i+1] ^ gray_sync[i];
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_count_o <= '0;
    end else begin
      dst_count_o <= dst_bin;
    end
  end

  `SHP_ASSERT_DOMAIN(src_clk_i, src_rst_ni)
  `SHP_ASSERT(GrayOneBit_A, $onehot0(gray_q ^ $past(gray_q)), src_clk_i, src_rst_ni)

endmodule
