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
  logic [4:0]  addr_q;
  int          remaining_q;
  int          latency_q;

  // Latency range in cycles, drawn from at reset and after every acknowledge
  int min_latency = 1;
  int max_latency = MAX_LATENCY;

  function automatic void set_word(int index, logic [31:0] data);
    if (index < 0 || index >= WORDS) begin
      $fatal(1, "ol_fuse_model: word %0d", index);
    end
    words_q[index] = data;
  endfunction

  function automatic void set_latency(int low, int high);
    if (low < 1 || high < low) begin
      $fatal(1, "ol_fuse_model: latency %0d to %0d", low, high);
    end
    min_latency = low;
    max_latency = high;
  endfunction

  // The latency counts from the first cycle the request is seen to the ack cycle, and is drawn
  // one request ahead so that a latency of one needs no combinational ack. Outside the ack cycle
  // the data lines carry noise, so a requester that samples them early is caught. The box
  // answers the word it took with the request, and finishes a request that was taken even when
  // the requester has dropped it since.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      addr_q <= '0;
      remaining_q <= 0;
      latency_q <= int'($urandom_range(max_latency, min_latency));
      ack_o <= 1'b0;
      data_o <= '0;
    end else begin
      ack_o <= 1'b0;
      data_o <= $urandom();
      if (ack_o) begin
        busy_q <= 1'b0;
        latency_q <= int'($urandom_range(max_latency, min_latency));
      end else if (busy_q) begin
        if (remaining_q == 0) begin
          ack_o <= 1'b1;
          data_o <= words_q[addr_q];
        end else begin
          remaining_q <= remaining_q - 1;
        end
      end else if (req_i) begin
        addr_q <= addr_i;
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
