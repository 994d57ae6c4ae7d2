module ol_tap
  import ol_pkg::*;
(
  input  logic      tck_i,
  input  logic      trst_ni,
  input  logic      tms_i,
  input  logic      tdi_i,
  output logic      tdo_o,
  output logic      tdo_en_o,
  input  logic [1:0] strap_i,
  input  logic      clk_i,
  input  logic      rst_ni,
  output host_req_t host_req_o,
  input  host_rsp_t host_rsp_i
);
endmodule
