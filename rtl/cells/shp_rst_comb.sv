// Reset combiner: an active-low reset asserted while any of its inputs is.
`include "shp_assert.svh"

module shp_rst_comb #(
  parameter int unsigned Width = 2
) (
  input  logic [Width-1:0] rst_ni,
  output logic             rst_no
);

  assign rst_no = &rst_ni;

endmodule
