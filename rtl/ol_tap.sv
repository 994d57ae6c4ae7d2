// JTAG test access port with IDCODE, BYPASS and a register access data register.
// Update-DR of an access word with its valid bit set raises a request level on TCK, which a
// four-phase handshake carries into the core clock domain. The core side presents the access to
// the register file and returns the result with the acknowledge, and a later Capture-DR shows it.
// The request on the TCK side is reset by the core reset, never by TRST, and its fields copy shift
// stages that TRST does not clear, so a TAP reset at the update edge starts either the whole
// access or none of it.

`include "ol_assert.svh"

module ol_tap
  import ol_pkg::*;
#(
    parameter logic [11:0] PART    = IDCODE_PART,
    parameter logic [ 3:0] VERSION = IDCODE_VERSION
) (
    input  logic            tck_i,
    input  logic            trst_ni,
    input  logic            tms_i,
    input  logic            tdi_i,
    output logic            tdo_o,
    output logic            tdo_en_o,
    input  logic      [1:0] strap_i,
    input  logic            clk_i,
    input  logic            rst_ni,
    output host_req_t       host_req_o,
    input  host_rsp_t       host_rsp_i
);

  typedef enum logic [3:0] {
    TAP_RESET      = 4'd0,
    TAP_IDLE       = 4'd1,
    TAP_SELECT_DR  = 4'd2,
    TAP_CAPTURE_DR = 4'd3,
    TAP_SHIFT_DR   = 4'd4,
    TAP_EXIT1_DR   = 4'd5,
    TAP_PAUSE_DR   = 4'd6,
    TAP_EXIT2_DR   = 4'd7,
    TAP_UPDATE_DR  = 4'd8,
    TAP_SELECT_IR  = 4'd9,
    TAP_CAPTURE_IR = 4'd10,
    TAP_SHIFT_IR   = 4'd11,
    TAP_EXIT1_IR   = 4'd12,
    TAP_PAUSE_IR   = 4'd13,
    TAP_EXIT2_IR   = 4'd14,
    TAP_UPDATE_IR  = 4'd15
  } tap_state_e;

  typedef enum logic [1:0] {
    DR_BYPASS = 2'd0,
    DR_IDCODE = 2'd1,
    DR_ACCESS = 2'd2
  } dr_sel_e;

  // Access word as shifted in
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
  } access_word_t;

  // Capture word as shifted out
  localparam int unsigned CAPTURE_PAD_W = ACCESS_DR_W - REG_DATA_W - 4;

  typedef struct packed {
    logic [CAPTURE_PAD_W-1:0] pad;
    logic                     in_reset;
    logic                     error;
    logic                     overrun;
    logic                     ready;
    logic [REG_DATA_W-1:0]    rdata;
  } capture_word_t;

  localparam int unsigned IDCODE_W = 32;
  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0101;

  // TAP state machine
  tap_state_e state_q;
  tap_state_e state_d;

  always_comb begin
    unique case (state_q)
      TAP_RESET:      state_d = tms_i ? TAP_RESET : TAP_IDLE;
      TAP_IDLE:       state_d = tms_i ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR:  state_d = tms_i ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: state_d = tms_i ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   state_d = tms_i ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   state_d = tms_i ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   state_d = tms_i ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   state_d = tms_i ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  state_d = tms_i ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR:  state_d = tms_i ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: state_d = tms_i ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   state_d = tms_i ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   state_d = tms_i ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   state_d = tms_i ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   state_d = tms_i ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:  state_d = tms_i ? TAP_SELECT_DR : TAP_IDLE;
      default:        state_d = TAP_RESET;
    endcase
  end

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      state_q <= TAP_RESET;
    end else begin
      state_q <= state_d;
    end
  end

  // Instruction register
  // Update-IR and Update-DR act on the falling edge of TCK, as the standard has it, so an access
  // is taken before a TRST that follows the update by less than half a period.
  logic [IR_W-1:0] ir_shift_q;
  logic [IR_W-1:0] ir_q;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ir_shift_q <= '0;
    end else if (state_q == TAP_CAPTURE_IR) begin
      ir_shift_q <= IR_CAPTURE;
    end else if (state_q == TAP_SHIFT_IR) begin
      ir_shift_q <= {tdi_i, ir_shift_q[IR_W-1:1]};
    end
  end

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ir_q <= IR_IDCODE;
    end else if (state_q == TAP_RESET) begin
      ir_q <= IR_IDCODE;
    end else if (state_q == TAP_UPDATE_IR) begin
      ir_q <= ir_shift_q;
    end
  end

  dr_sel_e dr_sel;

  always_comb begin
    unique case (ir_q)
      IR_IDCODE: dr_sel = DR_IDCODE;
      IR_ACCESS: dr_sel = DR_ACCESS;
      IR_BYPASS: dr_sel = DR_BYPASS;
      default:   dr_sel = DR_BYPASS;
    endcase
  end

  // Core reset seen on TCK
  logic tck_rst_n;
  logic status_rst_n;

  ol_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_rst_sync (
      .clk_i (tck_i),
      .rst_ni(rst_ni),
      .data_i(1'b1),
      .data_o(tck_rst_n)
  );

  // The access flags are lost on either reset, while the request itself survives TRST.
  assign status_rst_n = trst_ni & tck_rst_n;

  // Data registers
  logic          [ACCESS_DR_W-1:0] dr_q;
  logic          [   IDCODE_W-1:0] idcode;
  capture_word_t                   capture;
  access_word_t                    update_word;

  assign idcode = {VERSION, PART, 2'b00, strap_i, JEDEC_MANUF, 1'b1};
  assign update_word = access_word_t'(dr_q);

  // The shift stages have no reset, because Capture-DR loads every stage before a shift or an
  // update reads it. A TRST clear here could reach the access fields half done at the update edge.
  always_ff @(posedge tck_i) begin
    if (state_q == TAP_CAPTURE_DR) begin
      unique case (dr_sel)
        DR_IDCODE: dr_q <= ACCESS_DR_W'(idcode);
        DR_ACCESS: dr_q <= capture;
        default:   dr_q <= '0;
      endcase
    end else if (state_q == TAP_SHIFT_DR) begin
      unique case (dr_sel)
        DR_IDCODE: dr_q[IDCODE_W-1:0] <= {tdi_i, dr_q[IDCODE_W-1:1]};
        DR_ACCESS: dr_q <= {tdi_i, dr_q[ACCESS_DR_W-1:1]};
        default:   dr_q[0] <= tdi_i;
      endcase
    end
  end

  // TDO on the falling edge
  logic tdo_q;
  logic tdo_en_q;

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tdo_q <= 1'b0;
      tdo_en_q <= 1'b0;
    end else begin
      tdo_q <= (state_q == TAP_SHIFT_IR) ? ir_shift_q[0] : dr_q[0];
      tdo_en_q <= (state_q == TAP_SHIFT_IR) || (state_q == TAP_SHIFT_DR);
    end
  end

  assign tdo_o = tdo_q;
  assign tdo_en_o = tdo_en_q;

  // Crossing, TCK side, on the falling edge
  logic                  req_q;
  logic                  write_q;
  logic [REG_ADDR_W-1:0] addr_q;
  logic [REG_DATA_W-1:0] wdata_q;
  logic                  ack_sync;
  logic                  busy;
  logic                  access_update;
  logic                  start;
  logic                  finish;

  assign access_update = (state_q == TAP_UPDATE_DR) && (dr_sel == DR_ACCESS) && update_word.valid;
  assign busy = req_q | ack_sync;
  assign start = access_update && !busy;
  assign finish = req_q && ack_sync;

  always_ff @(negedge tck_i or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      req_q <= 1'b0;
    end else if (start) begin
      req_q <= 1'b1;
    end else if (finish) begin
      req_q <= 1'b0;
    end
  end

  // The fields follow the shift stages until the request is up, so they load in the same edge as
  // the request without any term that TRST clears. A TRST at that edge can then catch only the
  // request bit, and the access runs whole or not at all.
  always_ff @(negedge tck_i) begin
    if (!busy) begin
      write_q <= update_word.write;
      addr_q  <= update_word.addr;
      wdata_q <= update_word.wdata;
    end
  end

  // Access status
  logic                  captured_q;
  logic                  keep_q;
  logic                  ready_q;
  logic                  overrun_q;
  logic                  error_q;
  logic [REG_DATA_W-1:0] rdata_q;
  logic                  core_error_q;
  logic [REG_DATA_W-1:0] core_rdata_q;

  // The overrun flag clears on the falling edge after the capture that showed it.
  always_ff @(posedge tck_i or negedge status_rst_n) begin
    if (!status_rst_n) begin
      captured_q <= 1'b0;
    end else begin
      captured_q <= (state_q == TAP_CAPTURE_DR) && (dr_sel == DR_ACCESS);
    end
  end

  always_ff @(negedge tck_i or negedge status_rst_n) begin
    if (!status_rst_n) begin
      keep_q <= 1'b0;
      ready_q <= 1'b0;
      overrun_q <= 1'b0;
    end else begin
      if (start) begin
        keep_q  <= 1'b1;
        ready_q <= 1'b0;
      end else if (finish) begin
        keep_q <= 1'b0;
        if (keep_q) begin
          ready_q <= 1'b1;
        end
      end

      if (access_update && busy) begin
        overrun_q <= 1'b1;
      end else if (captured_q) begin
        overrun_q <= 1'b0;
      end
    end
  end

  // The result has no reset and counts only while ready_q is set. A core reset that meets a
  // Capture-DR then catches single flag bits, never a half-cleared result.
  always_ff @(negedge tck_i) begin
    if (finish && keep_q) begin
      error_q <= core_error_q;
      rdata_q <= core_rdata_q;
    end
  end

  always_comb begin
    capture = '0;
    capture.in_reset = ~tck_rst_n;
    capture.error = error_q;
    capture.overrun = overrun_q;
    capture.ready = ready_q;
    capture.rdata = rdata_q;
  end

  // Crossing, core side
  logic      req_sync;
  logic      ack_q;
  host_req_t host_req_q;

  ol_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(req_q),
      .data_o(req_sync)
  );

  // The TCK-side fields are stable while the request is up, so they are sampled here without a
  // synchronizer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_req_q <= '0;
      ack_q <= 1'b0;
      core_error_q <= 1'b0;
      core_rdata_q <= '0;
    end else begin
      if (req_sync && !ack_q && !host_req_q.valid) begin
        host_req_q.valid <= 1'b1;
        host_req_q.write <= write_q;
        host_req_q.addr  <= addr_q;
        host_req_q.wdata <= wdata_q;
        host_req_q.strb  <= '1;
      end else if (host_req_q.valid && host_rsp_i.done) begin
        host_req_q.valid <= 1'b0;
        ack_q <= 1'b1;
        core_error_q <= host_rsp_i.err;
        core_rdata_q <= host_rsp_i.rdata;
      end else if (ack_q && !req_sync) begin
        ack_q <= 1'b0;
      end
    end
  end

  assign host_req_o = host_req_q;

  ol_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk_i (tck_i),
      .rst_ni(tck_rst_n),
      .data_i(ack_q),
      .data_o(ack_sync)
  );

  // Four-phase handshake, TCK side
`ifndef SYNTHESIS
  logic tck_n;
  assign tck_n = ~tck_i;
`endif

  `OL_ASSERT(a_req_until_ack, req_q && !ack_sync |=> req_q, tck_n, tck_rst_n)
  `OL_ASSERT(a_data_stable, req_q |=> $stable({write_q, addr_q, wdata_q}), tck_n, tck_rst_n)
  `OL_ASSERT(a_data_with_req,
             $rose(req_q) |-> {write_q, addr_q, wdata_q} ==
                 $past({update_word.write, update_word.addr, update_word.wdata}), tck_n, tck_rst_n)
  `OL_ASSERT(a_no_req_before_ack_low, !req_q && ack_sync |=> !req_q, tck_n, tck_rst_n)
  `OL_ASSERT(a_ready_not_busy, ready_q |-> !req_q, tck_n, status_rst_n)
  `OL_ASSERT(a_tdo_en_shift, tdo_en_o == (state_q inside {TAP_SHIFT_DR, TAP_SHIFT_IR}), tck_i,
             trst_ni)

  // Four-phase handshake, core side
  `OL_ASSERT(a_sync_until_ack, req_sync && !ack_q |=> req_sync, clk_i, rst_ni)
  `OL_ASSERT(a_ack_until_release, ack_q && req_sync |=> ack_q, clk_i, rst_ni)
  `OL_ASSERT(a_valid_until_done, host_req_o.valid && !host_rsp_i.done |=> host_req_o.valid, clk_i,
             rst_ni)
  `OL_ASSERT(a_req_stable, host_req_o.valid && !host_rsp_i.done |=> $stable(host_req_o), clk_i,
             rst_ni)
  `OL_ASSERT(a_done_while_valid, host_rsp_i.done |-> host_req_o.valid, clk_i, rst_ni)
  `OL_ASSERT(a_valid_not_acked, host_req_o.valid |-> !ack_q && req_sync, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_valid_known, host_req_o.valid, clk_i, rst_ni)
  `OL_COVER(c_overrun, access_update && busy, tck_n, tck_rst_n)
  `OL_COVER(c_discarded, finish && !keep_q, tck_n, tck_rst_n)

endmodule
