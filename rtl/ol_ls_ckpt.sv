// Checkpoint of the cores' architectural state: STATE_WORDS words and the PC in flops, each with
// an even parity bit. A verified record writes up to two words and the PC, START clears it to the
// boot state, and the restore and software read it one entry at a time.

`include "ol_assert.svh"

module ol_ls_ckpt
  import ol_ls_pkg::*;
#(
    parameter int unsigned STATE_WORDS = 64
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic    [ADDR_W-1:0] boot_addr_i,
    input  retire_t              record_i,
    input  logic                 apply_i,
    input  logic                 rd_en_i,
    input  logic    [ INDEX_W:0] rd_index_i,
    output logic    [DATA_W-1:0] rd_data_o,
    output logic                 parity_err_o,
    output logic    [ADDR_W-1:0] pc_o,
    input  logic    [ INDEX_W:0] sw_index_i,
    output logic    [DATA_W-1:0] sw_data_o
);

  if (STATE_WORDS < 2 || STATE_WORDS > MAX_STATE_WORDS) begin : g_bad_words
    $error("ol_ls_ckpt: STATE_WORDS must be 2 to 64");
  end

  localparam int unsigned WORD_INDEX_W = $clog2(STATE_WORDS);

  typedef logic [DATA_W:0] entry_t;

  // Entry with its parity bit on top
  function automatic entry_t with_parity(input logic [DATA_W-1:0] data);
    return {parity32(data), data};
  endfunction

  // Next value of every entry
  entry_t                   word_d       [STATE_WORDS];
  logic   [STATE_WORDS-1:0] word_en;
  entry_t                   pc_d;
  logic                     pc_en;
  entry_t                   write0_entry;
  entry_t                   write1_entry;

  assign write0_entry = with_parity(record_i.write0.data);
  assign write1_entry = with_parity(record_i.write1.data);

  always_comb begin
    for (int unsigned word = 0; word < STATE_WORDS; word++) begin
      word_en[word] = clear_i;
      word_d[word]  = with_parity('0);
      if (apply_i) begin
        if (record_i.write1.valid && record_i.write1.index == INDEX_W'(word)) begin
          word_en[word] = 1'b1;
          word_d[word]  = write1_entry;
        end else if (record_i.write0.valid && record_i.write0.index == INDEX_W'(word)) begin
          word_en[word] = 1'b1;
          word_d[word]  = write0_entry;
        end
      end
    end

    pc_en = clear_i || apply_i;
    pc_d  = clear_i ? with_parity(boot_addr_i) : with_parity(record_i.next_pc);
  end

  // Storage
  logic [DATA_W:0] word_q[STATE_WORDS];
  logic [DATA_W:0] pc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned word = 0; word < STATE_WORDS; word++) begin
        word_q[word] <= with_parity('0);
      end
      pc_q <= with_parity('0);
    end else begin
      for (int unsigned word = 0; word < STATE_WORDS; word++) begin
        if (word_en[word]) begin
          word_q[word] <= word_d[word];
        end
      end
      if (pc_en) begin
        pc_q <= pc_d;
      end
    end
  end

  assign pc_o = pc_q[DATA_W-1:0];

  // Reads, a word, the PC or zero
  entry_t rd_entry;
  entry_t sw_entry;

  always_comb begin
    if (rd_index_i < (INDEX_W + 1)'(STATE_WORDS)) begin
      rd_entry = word_q[rd_index_i[WORD_INDEX_W-1:0]];
    end else if (rd_index_i == CKPT_PC_INDEX) begin
      rd_entry = pc_q;
    end else begin
      rd_entry = with_parity('0);
    end

    if (sw_index_i < (INDEX_W + 1)'(STATE_WORDS)) begin
      sw_entry = word_q[sw_index_i[WORD_INDEX_W-1:0]];
    end else if (sw_index_i == CKPT_PC_INDEX) begin
      sw_entry = pc_q;
    end else begin
      sw_entry = with_parity('0);
    end
  end

  assign rd_data_o    = rd_entry[DATA_W-1:0];
  assign parity_err_o = rd_en_i && (^rd_entry);
  assign sw_data_o    = sw_entry[DATA_W-1:0];

  // The record's flags and valid bit belong to the data port and the controller, and the window
  // takes no parity check
  logic unused_bits;
  assign unused_bits = ^{record_i.valid, record_i.flags, sw_entry[DATA_W]};

  // Writes and reads
  `OL_ASSERT(a_clear_apply, !(clear_i && apply_i), clk_i, rst_ni)
  `OL_ASSERT(a_read_index,
             rd_en_i |-> rd_index_i < (INDEX_W + 1)'(STATE_WORDS) || rd_index_i == CKPT_PC_INDEX,
             clk_i, rst_ni)
  `OL_ASSERT(a_pc_parity, pc_en |-> !(^pc_d), clk_i, rst_ni)

  for (genvar word = 0; word < STATE_WORDS; word++) begin : g_word_check
    `OL_ASSERT(a_word_parity, word_en[word] |-> !(^word_d[word]), clk_i, rst_ni)
  end

  `OL_COVER(
      c_same_index,
      apply_i && record_i.write0.valid && record_i.write1.valid && record_i.write0.index == record_i.write1.index,
      clk_i, rst_ni)
  `OL_COVER(
      c_both_writes,
      apply_i && record_i.write0.valid && record_i.write1.valid && record_i.write0.index != record_i.write1.index,
      clk_i, rst_ni)
  if (STATE_WORDS < 2 ** INDEX_W) begin : g_index_cover
    `OL_COVER(c_index_ignored,
              apply_i && record_i.write0.valid && record_i.write0.index >= INDEX_W'(STATE_WORDS),
              clk_i, rst_ni)
  end

  `OL_COVER(c_parity_error, parity_err_o, clk_i, rst_ni)
  `OL_COVER(c_clear, clear_i, clk_i, rst_ni)

endmodule
