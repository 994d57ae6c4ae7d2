// Unit testbench of the lockstep checkpoint

module ol_ls_ckpt_tb
  import ol_ls_pkg::*;
#(
    parameter int unsigned STATE_WORDS = 64
);

  localparam realtime CLK_HALF = 7.812ns;
  localparam realtime DRIVE_DELAY = 1ns;
  localparam realtime SETTLE_DELAY = 1ns;
  localparam int unsigned RANDOM_CYCLES = 20_000;
  localparam int unsigned ENTRIES = 2 ** (INDEX_W + 1);

  // Stimulus
  logic                 clk;
  logic                 rst_n;
  logic                 clear;
  logic    [ADDR_W-1:0] boot_addr;
  retire_t              record;
  logic                 apply;
  logic                 rd_en;
  logic    [ INDEX_W:0] rd_index;
  logic    [ INDEX_W:0] sw_index;

  // Responses
  logic    [DATA_W-1:0] rd_data;
  logic                 parity_err;
  logic    [ADDR_W-1:0] pc;
  logic    [DATA_W-1:0] sw_data;

  ol_ls_ckpt #(
      .STATE_WORDS(STATE_WORDS)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .boot_addr_i (boot_addr),
      .record_i    (record),
      .apply_i     (apply),
      .rd_en_i     (rd_en),
      .rd_index_i  (rd_index),
      .rd_data_o   (rd_data),
      .parity_err_o(parity_err),
      .pc_o        (pc),
      .sw_index_i  (sw_index),
      .sw_data_o   (sw_data)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Result
  string       test_name;
  int unsigned seed;
  longint      cycle;

  function automatic void fail(input string reason);
    $error("TEST FAILED: %s (edge %0d, %t)", reason, cycle, $realtime);
    $finish;
  endfunction

  // Random numbers from the seed alone
  logic [63:0] rng_state;

  function automatic logic [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return (rand64() % 64'd100) < 64'(percent);
  endfunction

  // Reference: the words, the PC and which entries hold a planted parity error
  logic [DATA_W-1:0] model_word[STATE_WORDS];
  logic [ADDR_W-1:0] model_pc;
  bit                bad_parity[    ENTRIES];

  function automatic logic [DATA_W-1:0] model_read(input int unsigned index);
    if (index < STATE_WORDS) return model_word[index];
    if (index == int'(CKPT_PC_INDEX)) return model_pc;
    return '0;
  endfunction

  task automatic model_step();
    if (clear) begin
      foreach (model_word[word]) model_word[word] = '0;
      model_pc = boot_addr;
      foreach (bad_parity[entry]) bad_parity[entry] = 1'b0;
    end else if (apply) begin
      if (record.write0.valid && record.write0.index < STATE_WORDS) begin
        model_word[record.write0.index] = record.write0.data;
        bad_parity[record.write0.index] = 1'b0;
      end
      if (record.write1.valid && record.write1.index < STATE_WORDS) begin
        model_word[record.write1.index] = record.write1.data;
        bad_parity[record.write1.index] = 1'b0;
      end
      model_pc = record.next_pc;
      bad_parity[CKPT_PC_INDEX] = 1'b0;
    end
  endtask

  // Combinational reads as driven
  task automatic check_reads();
    #(SETTLE_DELAY);
    if (rd_data !== model_read(rd_index)) begin
      fail($sformatf("restore read %0d: %h, expected %h", rd_index, rd_data, model_read(rd_index)));
    end
    if (parity_err !== (rd_en && bad_parity[rd_index])) begin
      fail($sformatf("parity error %b at %0d", parity_err, rd_index));
    end
    if (sw_data !== model_read(sw_index)) begin
      fail($sformatf("window read %0d: %h, expected %h", sw_index, sw_data, model_read(sw_index)));
    end
    if (pc !== model_pc) fail($sformatf("PC %h, expected %h", pc, model_pc));
  endtask

  task automatic step();
    check_reads();
    @(posedge clk);
    model_step();
    cycle++;
    #(DRIVE_DELAY);
  endtask

  function automatic state_write_t random_write();
    state_write_t write;
    write.valid = chance(70);
    write.index = chance(80) ? INDEX_W'(rand64() % 64'(STATE_WORDS)) : INDEX_W'(rand64());
    write.data  = DATA_W'(rand64());
    return write;
  endfunction

  function automatic logic [INDEX_W:0] read_index();
    return chance(10) ? CKPT_PC_INDEX : (INDEX_W + 1)'(rand64() % 64'(STATE_WORDS));
  endfunction

  task automatic drive_idle();
    clear = 1'b0;
    apply = 1'b0;
    boot_addr = ADDR_W'(rand64());
    record.valid = chance(50);
    record.flags = 3'(rand64());
    record.next_pc = ADDR_W'(rand64());
    record.write0 = random_write();
    record.write1 = random_write();
    rd_en = chance(30);
    rd_index = read_index();
    sw_index = (INDEX_W + 1)'(rand64());
  endtask

  // Random clears, records and reads
  task automatic test_random();
    for (int unsigned i = 0; i < RANDOM_CYCLES; i++) begin
      drive_idle();
      if (chance(3)) begin
        clear = 1'b1;
      end else if (chance(40)) begin
        apply = 1'b1;
        if (chance(10)) record.write1.index = record.write0.index;
      end
      step();
    end
  endtask

  // A parity error planted in a word and in the PC is seen by a restore read only, and the next
  // write of the entry removes it
  task automatic plant(input int unsigned entry);
    logic [DATA_W:0] bad;
    int unsigned     flipped;
    bad = {^model_read(entry), model_read(entry)};
    flipped = int'(rand64() % 64'(DATA_W + 1));
    bad[flipped] ^= 1'b1;
    case (entry)
      0: force u_dut.word_q[0] = bad;
      STATE_WORDS - 1: force u_dut.word_q[STATE_WORDS-1] = bad;
      default: force u_dut.pc_q = bad;
    endcase
    #(DRIVE_DELAY);
    case (entry)
      0: release u_dut.word_q[0];
      STATE_WORDS - 1: release u_dut.word_q[STATE_WORDS-1];
      default: release u_dut.pc_q;
    endcase
    bad_parity[entry] = 1'b1;
    if (entry < STATE_WORDS) begin
      model_word[entry] = bad[DATA_W-1:0];
    end else begin
      model_pc = bad[DATA_W-1:0];
    end
  endtask

  task automatic test_parity();
    int unsigned entries[3];
    entries = '{0, STATE_WORDS - 1, int'(CKPT_PC_INDEX)};
    test_random();
    foreach (entries[i]) begin
      plant(entries[i]);
      repeat (4) begin
        drive_idle();
        rd_en = 1'b1;
        rd_index = (INDEX_W + 1)'(entries[i]);
        sw_index = rd_index;
        step();
        drive_idle();
        rd_en = 1'b0;
        rd_index = (INDEX_W + 1)'(entries[i]);
        step();
      end
      drive_idle();
      apply = 1'b1;
      record.write0 = '{valid: 1'b1, index: INDEX_W'(entries[i]), data: DATA_W'(rand64())};
      step();
      drive_idle();
      rd_en = 1'b1;
      rd_index = (INDEX_W + 1)'(entries[i]);
      step();
    end
  endtask

  initial begin
    cycle = 0;
    rst_n = 1'b0;
    foreach (model_word[word]) model_word[word] = '0;
    model_pc = '0;
    foreach (bad_parity[entry]) bad_parity[entry] = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) << 1);
    void'(rand64());
    $display("test %s, seed %0d", test_name, seed);

    drive_idle();
    rd_en = 1'b0;
    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    check_reads();
    rst_n = 1'b1;

    case (test_name)
      "random": test_random();
      "parity": test_parity();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase

    $display("TEST PASSED");
    $finish;
  end

endmodule
