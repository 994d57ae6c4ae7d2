// SoC side of both ports of ol_lockstep: memory, device region, interrupt lines

module ol_ls_soc_model
  import ol_ls_pkg::*;
#(
    parameter int unsigned IRQS = 8,
    parameter int unsigned OUTSTANDING = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  fetch_req_t            fetch_req_i,
    output logic                  fetch_ready_o,
    output rsp_t                  fetch_rsp_o,
    input  soc_req_t              data_req_i,
    output logic                  data_ready_o,
    output rsp_t                  data_rsp_o,
    output logic       [IRQS-1:0] irq_o
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam int FETCH = 0;
  localparam int DATA = 1;
  localparam int MEM_WORDS = 16384;

  localparam logic [31:0] DEVICE_BASE = 32'h8000_0000;
  localparam logic [31:0] FIFO_ADDR = 32'h8000_0000;
  localparam logic [31:0] TRACE_ADDR = 32'h8000_0004;
  localparam logic [31:0] IRQ_STATUS_ADDR = 32'h8000_0008;
  localparam logic [31:0] IRQ_CLEAR_ADDR = 32'h8000_000C;
  localparam logic [31:0] SLOW_ADDR = 32'h8000_0010;
  localparam logic [31:0] ERROR_FIRST = 32'h8000_0020;
  localparam logic [31:0] ERROR_LAST = 32'h8000_003F;

  // One accepted transaction
  typedef struct {
    longint      cycle;
    bit          write;
    logic [31:0] addr;
    logic [3:0]  be;
    logic [31:0] data;
    bit          err;
  } access_t;

  typedef struct {
    longint      due;
    logic [31:0] data;
    bit          err;
  } pending_t;

  // Memory, the words that answer with an error, and the device region's state
  logic [31:0] mem[MEM_WORDS];
  bit error_word[int unsigned];
  int unsigned fifo_reads = 0;
  int unsigned trace_writes = 0;
  int unsigned slow_reads = 0;
  logic [IRQS-1:0] irq_lines = '0;

  // Every accepted data transaction, the device ones apart, and every fetch
  access_t data_log[$];
  access_t device_log[$];
  access_t fetch_log[$];

  // Test controls, per port: latency in cycles from acceptance to the response (1 answers in the
  // next cycle), back-pressure as the percentage of cycles with ready low, and a hold that keeps
  // ready low
  int latency_min[2] = '{1, 1};
  int latency_max[2] = '{1, 1};
  int stall_percent[2] = '{0, 0};
  bit hold_ready[2] = '{1'b0, 1'b0};
  int slow_latency = 40;
  bit hold_responses[2] = '{1'b0, 1'b0};

  // When clear, the SoC does not share rst_ni: what it owes survives the reset and is answered
  bit shares_reset = 1'b1;

  // Observations
  longint cycle = 0;
  int in_flight[2] = '{0, 0};
  int max_in_flight[2] = '{0, 0};
  int accepted[2] = '{0, 0};
  int answered[2] = '{0, 0};
  int errors = 0;
  int fetches_into_device = 0;
  int responses_in_reset = 0;

  pending_t pending[2][$];
  longint last_due[2] = '{0, 0};
  fetch_req_t fetch_held;
  soc_req_t data_held;
  bit fetch_waiting = 1'b0;
  bit data_waiting = 1'b0;

  // Own random stream, so the test thread's draws do not depend on this block
  int unsigned rng = 32'h50C0_1A7E;

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) rng = rng ^ (seed * 32'h9E37_79B9);
    if (rng == 0) rng = 1;
    for (int i = 0; i < MEM_WORDS; i++) mem[i] = '0;
  end

  function automatic int draw(int low, int high);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    if (high <= low) return low;
    return low + int'(rng % (high - low + 1));
  endfunction

  function automatic void rule_error(string text);
    errors++;
    if (errors <= 20) $error("SoC model: %s (cycle %0d)", text, cycle);
  endfunction

  // Test controls, called hierarchically
  function automatic void set_latency(int port, int low, int high);
    latency_min[port] = (low < 1) ? 1 : low;
    latency_max[port] = (high < latency_min[port]) ? latency_min[port] : high;
  endfunction

  function automatic void set_stall(int port, int percent);
    stall_percent[port] = percent;
  endfunction

  function automatic void set_error_word(logic [31:0] addr, bit on);
    if (on) error_word[addr[31:2]] = 1'b1;
    else if (error_word.exists(addr[31:2])) error_word.delete(addr[31:2]);
  endfunction

  // Lines raised by the test take effect at the next clock edge, as if driven by a flop
  logic [IRQS-1:0] irq_raise = '0;
  logic [IRQS-1:0] irq_q = '0;

  function automatic void raise_irq(logic [IRQS-1:0] lines);
    irq_raise |= lines;
  endfunction

  function automatic logic [31:0] fifo_value(int unsigned k);
    return (k * 32'h9E37_79B9) ^ 32'h5A5A_0000;
  endfunction

  function automatic void write_word(logic [31:0] addr, logic [31:0] data);
    if (addr < MEM_WORDS * 4) mem[addr[15:2]] = data;
  endfunction

  function automatic logic [31:0] read_word(logic [31:0] addr);
    if (addr < MEM_WORDS * 4) return mem[addr[15:2]];
    return 'x;
  endfunction

  function automatic void clear_logs();
    data_log.delete();
    device_log.delete();
    fetch_log.delete();
  endfunction

  // The device region and the words outside memory answer by address
  function automatic bit is_device(logic [31:0] addr);
    return addr >= DEVICE_BASE;
  endfunction

  function automatic bit is_error(logic [31:0] addr, bit device);
    if (error_word.exists(addr[31:2])) return 1'b1;
    if (device) return addr >= ERROR_FIRST && addr <= ERROR_LAST;
    return addr >= MEM_WORDS * 4;
  endfunction

  function automatic int unsigned take_latency(int port, logic [31:0] addr, bit device);
    if (port == DATA && device && addr[31:2] == SLOW_ADDR[31:2]) return slow_latency;
    return draw(latency_min[port], latency_max[port]);
  endfunction

  function automatic void queue_response(int port, int unsigned latency, logic [31:0] data,
                                         bit err);
    pending_t entry;
    entry.due = cycle + latency;
    if (entry.due <= last_due[port]) entry.due = last_due[port] + 1;
    last_due[port] = entry.due;
    entry.data = data;
    entry.err = err;
    pending[port].push_back(entry);
    in_flight[port]++;
    accepted[port]++;
    if (in_flight[port] > max_in_flight[port]) max_in_flight[port] = in_flight[port];
    if (in_flight[port] > OUTSTANDING)
      rule_error($sformatf("%s port has %0d transactions in flight, above OUTSTANDING %0d",
                           port == FETCH ? "fetch" : "data", in_flight[port], OUTSTANDING));
  endfunction

  function automatic void accept_fetch(fetch_req_t request);
    access_t entry;
    bit err;
    logic [31:0] data;
    if (is_device(request.addr)) fetches_into_device++;
    err = is_error(request.addr, is_device(request.addr)) || is_device(request.addr);
    data = err ? 32'h0 : mem[request.addr[15:2]];
    entry = '{cycle, 1'b0, request.addr, 4'hF, data, err};
    fetch_log.push_back(entry);
    queue_response(FETCH, take_latency(FETCH, request.addr, 1'b0), data, err);
  endfunction

  function automatic void accept_data(soc_req_t request);
    access_t entry;
    bit device;
    bit err;
    logic [31:0] data;
    logic [31:0] lanes;
    device = is_device(request.addr);
    err = is_error(request.addr, device);
    data = '0;
    lanes = {{8{request.be[3]}}, {8{request.be[2]}}, {8{request.be[1]}}, {8{request.be[0]}}};
    if (!request.write) begin
      if (!err && !device) data = mem[request.addr[15:2]];
      else if (!err) begin
        case (request.addr[31:2])
          FIFO_ADDR[31:2]: begin
            data = fifo_value(fifo_reads);
            fifo_reads++;
          end
          TRACE_ADDR[31:2]: data = trace_writes;
          IRQ_STATUS_ADDR[31:2]: data = 32'(irq_lines);
          SLOW_ADDR[31:2]: begin
            data = slow_reads;
            slow_reads++;
          end
          default: data = '0;
        endcase
      end
    end else if (!err) begin
      if (!device) mem[request.addr[15:2]] = (mem[request.addr[15:2]] & ~lanes) |
                                             (request.wdata & lanes);
      else begin
        trace_writes++;
        if (request.addr[31:2] == IRQ_CLEAR_ADDR[31:2])
          irq_lines &= ~IRQS'(request.wdata & lanes);
      end
    end
    entry = '{cycle, request.write, request.addr, request.be,
              request.write ? request.wdata : data, err};
    data_log.push_back(entry);
    if (device) device_log.push_back(entry);
    queue_response(DATA, take_latency(DATA, request.addr, device), request.write ? 32'h0 : data,
                   err);
  endfunction

  // Requests and responses: a request sampled at edge c with ready high is accepted there, and
  // a response of latency L is driven after edge c + L - 1 so that the block samples it at c + L
  function automatic void drop_owed();
    for (int port = 0; port < 2; port++) begin
      pending[port].delete();
      in_flight[port] = 0;
      last_due[port] = cycle;
    end
  endfunction

  function automatic void check_held(int port, bit valid, bit changed);
    if (port == FETCH) begin
      if (fetch_waiting && !valid) rule_error("fetch request withdrawn before it was accepted");
      else if (fetch_waiting && changed)
        rule_error("fetch request changed before it was accepted");
    end else begin
      if (data_waiting && !valid) rule_error("data request withdrawn before it was accepted");
      else if (data_waiting && changed) rule_error("data request changed before it was accepted");
    end
  endfunction

  function automatic rsp_t next_response(int port, bit in_reset);
    rsp_t response;
    response = '0;
    if (hold_responses[port] || pending[port].size() == 0) return response;
    if (pending[port][0].due > cycle + 1) return response;
    response.valid = 1'b1;
    response.err = pending[port][0].err;
    response.data = pending[port][0].data;
    void'(pending[port].pop_front());
    in_flight[port]--;
    answered[port]++;
    if (in_reset) responses_in_reset++;
    return response;
  endfunction

  // A SoC that shares the reset forgets what it owes at once
  always @(negedge rst_ni) begin
    if (shares_reset) begin
      drop_owed();
      irq_lines = '0;
    end
    fetch_waiting = 1'b0;
    data_waiting = 1'b0;
  end

  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni !== 1'b1) begin
      // Nothing is accepted in reset, and only a SoC that keeps its reset answers
      fetch_waiting = 1'b0;
      data_waiting = 1'b0;
      fetch_held = '0;
      data_held = '0;
      fetch_ready_o <= 1'b0;
      data_ready_o <= 1'b0;
      if (shares_reset) begin
        fetch_rsp_o <= '0;
        data_rsp_o <= '0;
      end else begin
        fetch_rsp_o <= next_response(FETCH, 1'b1);
        data_rsp_o <= next_response(DATA, 1'b1);
      end
    end else begin
      // Fetch port
      if ($isunknown(fetch_req_i.valid)) rule_error("fetch request valid unknown");
      check_held(FETCH, fetch_req_i.valid === 1'b1, fetch_req_i !== fetch_held);
      if (fetch_req_i.valid === 1'b1 && fetch_ready_o === 1'b1) begin
        if ($isunknown(fetch_req_i.addr)) rule_error("fetch address unknown");
        accept_fetch(fetch_req_i);
        fetch_waiting = 1'b0;
      end else begin
        fetch_waiting = fetch_req_i.valid === 1'b1;
      end
      fetch_held = fetch_req_i;

      // Data port
      if ($isunknown(data_req_i.valid)) rule_error("data request valid unknown");
      check_held(DATA, data_req_i.valid === 1'b1, data_req_i !== data_held);
      if (data_req_i.valid === 1'b1 && data_ready_o === 1'b1) begin
        if ($isunknown({data_req_i.write, data_req_i.addr, data_req_i.be}))
          rule_error("data request fields unknown");
        accept_data(data_req_i);
        data_waiting = 1'b0;
      end else begin
        data_waiting = data_req_i.valid === 1'b1;
      end
      data_held = data_req_i;

      // Readies and responses for the next edge
      fetch_ready_o <= !hold_ready[FETCH] && draw(0, 99) >= stall_percent[FETCH];
      data_ready_o <= !hold_ready[DATA] && draw(0, 99) >= stall_percent[DATA];
      fetch_rsp_o <= next_response(FETCH, 1'b0);
      data_rsp_o <= next_response(DATA, 1'b0);
    end
    irq_lines |= irq_raise;
    irq_raise = '0;
    irq_q <= irq_lines;
  end

  assign irq_o = irq_q;

endmodule
