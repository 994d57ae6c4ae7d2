// Fuse box with a random answer latency

module ol_fuse_model (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        req_i,
  input  logic [4:0]  addr_i,
  output logic        ack_o,
  output logic [31:0] data_o
);

  localparam int WORDS = 32;
  localparam int MAX_LATENCY = 16;

  // Initialized in the declaration, so that set_word at time zero is never undone
  logic [31:0] words_q [WORDS] = '{default: '0};
  logic        busy_q;
  int          remaining_q;
  int          latency_q;

  function automatic void set_word(int index, logic [31:0] data);
    if (index < 0 || index >= WORDS) begin
      $fatal(1, "ol_fuse_model: word %0d", index);
    end
    words_q[index] = data;
  endfunction

  // The latency counts from the first cycle the request is seen to the ack cycle, and is drawn
  // one request ahead so that a latency of one needs no combinational ack. Outside the ack cycle
  // the data lines carry noise, so a requester that samples them early is caught.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      remaining_q <= 0;
      latency_q <= int'($urandom_range(MAX_LATENCY, 1));
      ack_o <= 1'b0;
      data_o <= '0;
    end else begin
      ack_o <= 1'b0;
      data_o <= $urandom();
      if (ack_o) begin
        busy_q <= 1'b0;
        latency_q <= int'($urandom_range(MAX_LATENCY, 1));
      end else if (busy_q) begin
        if (remaining_q == 0) begin
          ack_o <= 1'b1;
          data_o <= words_q[addr_i];
        end else begin
          remaining_q <= remaining_q - 1;
        end
      end else if (req_i) begin
        if (latency_q == 1) begin
          ack_o <= 1'b1;
          data_o <= words_q[addr_i];
        end else begin
          busy_q <= 1'b1;
          remaining_q <= latency_q - 2;
        end
      end
    end
  end

  // Handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && !ack_o |=> req_i)
  else $error("ol_fuse_model: request dropped before its ack");

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && !ack_o |=> $stable(addr_i))
  else $error("ol_fuse_model: address changed while requested");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_o |=> !req_i)
  else $error("ol_fuse_model: request still high the cycle after its ack");

endmodule
