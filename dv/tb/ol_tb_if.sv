// Testbench interfaces of the Olivenite-MBIST top

interface ol_apb_if (
  input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input pready, prdata, pslverr;
  endclocking
endinterface

interface ol_jtag_if;
  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic tdo;
  logic tdo_en;
endinterface

// One memory: the functional port and a copy of the macro port
interface ol_func_if (
  input logic clk,
  input logic rst_n
);
  logic        req;
  logic        we;
  logic [12:0] addr;
  logic [63:0] wdata;
  logic [63:0] bmask;
  logic        ready;
  logic        rvalid;
  logic        err;
  logic [63:0] rdata;

  logic        men;
  logic        wen;
  logic        ren;
  logic [12:0] mem_addr;
  logic [63:0] din;
  logic [63:0] bm;
  logic [1:0]  rep_row_en;
  logic [11:0] rep_row0;
  logic [11:0] rep_row1;
  logic        rep_io_en;
  logic [5:0]  rep_io;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output req, we, addr, wdata, bmask;
    input ready, rvalid, err, rdata;
    input men, wen, ren, mem_addr, din, bm;
    input rep_row_en, rep_row0, rep_row1, rep_io_en, rep_io;
  endclocking

  // The monitor samples the requester's own outputs as well
  clocking mon @(posedge clk);
    default input #1step;
    input req, we, addr, wdata, bmask, ready, rvalid, err, rdata;
    input men, wen, ren, mem_addr, din, bm;
  endclocking

  // functional protocol
  logic transfer;
  assign transfer = req && ready;

  property p_read_response;
    @(posedge clk) disable iff (!rst_n) (transfer && !we) |=> rvalid;
  endproperty

  property p_write_silent;
    @(posedge clk) disable iff (!rst_n) (transfer && we) |=> !rvalid;
  endproperty

  property p_no_spurious_response;
    @(posedge clk) disable iff (!rst_n) !transfer |=> !(rvalid || err);
  endproperty

  property p_refused_read_zero;
    @(posedge clk) disable iff (!rst_n) (transfer && !we) ##1 err |-> rdata == '0;
  endproperty

  property p_macro_single_op;
    @(posedge clk) !(wen && ren);
  endproperty

  a_read_response: assert property (p_read_response)
    else ol_tb_pkg::tb_fail($sformatf("%m: read transfer without rvalid in the next cycle"));
  a_write_silent: assert property (p_write_silent)
    else ol_tb_pkg::tb_fail($sformatf("%m: rvalid after a write transfer"));
  a_no_spurious_response: assert property (p_no_spurious_response)
    else ol_tb_pkg::tb_fail($sformatf("%m: response without a transfer"));
  a_refused_read_zero: assert property (p_refused_read_zero)
    else ol_tb_pkg::tb_fail($sformatf("%m: refused read returned nonzero data"));
  a_macro_single_op: assert property (p_macro_single_op)
    else ol_tb_pkg::tb_fail($sformatf("%m: macro read and write in one cycle"));
endinterface
