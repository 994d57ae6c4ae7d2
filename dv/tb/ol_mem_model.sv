// Behavioural single-port SRAM macro with two spare rows, one spare I/O and injected faults

module ol_mem_model #(
  parameter int MEM_INDEX = 0,
  parameter int ADDR_BITS = 12,
  parameter int WIDTH = 32,
  parameter int COL_BITS = 2
) (
  input  logic             clk_i,
  input  logic             men_i,
  input  logic             wen_i,
  input  logic             ren_i,
  input  logic [12:0]      addr_i,
  input  logic [63:0]      din_i,
  input  logic [63:0]      bm_i,
  output logic [63:0]      dout_o,
  input  logic [1:0]       rep_row_en_i,
  input  logic [1:0][11:0] rep_row_i,
  input  logic             rep_io_en_i,
  input  logic [5:0]       rep_io_i
);

  localparam int WORDS = 1 << ADDR_BITS;
  localparam int COLS = 1 << COL_BITS;
  localparam int ROW_MASK = (1 << (ADDR_BITS - COL_BITS)) - 1;
  localparam int SPARE_ROWS = 2;
  localparam int MAX_WORDS = 8192;
  localparam int MAX_COLS = 4;

  // Cells: data bit b of slot s is s * 64 + b, the spare I/O cell of slot s is IO_BASE + s.
  // Slots below WORDS are array words, the others the words of the spare rows.
  localparam int SLOTS = WORDS + SPARE_ROWS * COLS;
  localparam int IO_BASE = SLOTS * 64;
  localparam logic [63:0] WIDTH_MASK = WIDTH >= 64 ? '1 : (64'd1 << WIDTH) - 64'd1;

  localparam int KIND_NONE = 0;
  localparam int KIND_SA0 = 1;
  localparam int KIND_SA1 = 2;
  localparam int KIND_TF_UP = 3;
  localparam int KIND_TF_DOWN = 4;
  localparam int KIND_CFID = 5;
  localparam int KIND_CFST = 6;
  localparam int KIND_CFWD = 7;
  localparam int KIND_AF_NONE = 8;
  localparam int KIND_AF_EXTRA = 9;
  localparam int KIND_AF_SHARED = 10;
  localparam int KIND_RET = 11;

  localparam string KIND_NAMES[12] = '{"", "sa0", "sa1", "tf_up", "tf_down", "cfid", "cfst",
                                        "cfwd", "af_none", "af_extra", "af_shared", "ret"};
  localparam int KIND_FIELDS[12] = '{0, 1, 1, 1, 1, 4, 4, 3, 1, 2, 2, 3};

  typedef struct {
    int     mem;
    int     kind;
    int     cell_id;
    int     victim;
    int     state;
    int     value;
    longint hold;
    longint loaded;
  } fault_t;

  // State
  bit [63:0] data_q     [SLOTS];
  bit        io_q       [SLOTS];
  bit        hot_q      [SLOTS];
  bit        hot_io_q   [SLOTS];
  int        decoder_q  [WORDS];
  int        other_q    [WORDS];
  fault_t    faults_q   [$];
  int        retention_count = 0;
  longint    cycle_q = 0;
  longint    last_access_q = 0;

  // Declaration initializers run before any initial block, so a testbench that loads faults at
  // time zero never races them. Only the output is set here.
  initial begin
    dout_o = '0;
  end

  // Cells
  function automatic bit raw_get(int cell_id);
    if (cell_id >= IO_BASE) begin
      return io_q[cell_id-IO_BASE];
    end
    return data_q[cell_id>>6][cell_id&63];
  endfunction

  function automatic void raw_set(int cell_id, bit value);
    if (cell_id >= IO_BASE) begin
      io_q[cell_id-IO_BASE] = value;
    end else begin
      data_q[cell_id>>6][cell_id&63] = value;
    end
  endfunction

  function automatic int stuck_value(int cell_id);
    int result = -1;
    foreach (faults_q[i]) begin
      if (result < 0 && faults_q[i].cell_id == cell_id) begin
        if (faults_q[i].kind == KIND_SA0) begin
          result = 0;
        end else if (faults_q[i].kind == KIND_SA1) begin
          result = 1;
        end
      end
    end
    return result;
  endfunction

  function automatic bit has_fault(int kind, int cell_id);
    foreach (faults_q[i]) begin
      if (faults_q[i].kind == kind && faults_q[i].cell_id == cell_id) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit cell_value(int cell_id);
    int stuck = stuck_value(cell_id);
    return stuck >= 0 ? bit'(stuck) : raw_get(cell_id);
  endfunction

  function automatic void force_cell(int cell_id, bit value);
    if (stuck_value(cell_id) < 0) begin
      raw_set(cell_id, value);
    end
  endfunction

  // Routing through the repair and the address decoder
  function automatic int io_bit();
    return rep_io_en_i && int'(rep_io_i) < WIDTH ? int'(rep_io_i) : -1;
  endfunction

  function automatic int word_slot(int addr);
    int row = (addr >> COL_BITS) & ROW_MASK;
    int slot = addr;
    for (int k = SPARE_ROWS - 1; k >= 0; k--) begin
      if (rep_row_en_i[k] && (int'(rep_row_i[k]) & ROW_MASK) == row) begin
        slot = WORDS + k * COLS + (addr & (COLS - 1));
      end
    end
    return slot;
  endfunction

  function automatic int route(int addr, int slot, int bit_index, output int cell0,
                               output int cell1);
    cell0 = addr * 64 + bit_index;
    cell1 = 0;
    if (bit_index == io_bit()) begin
      cell0 = IO_BASE + slot;
      return 1;
    end
    if (slot != addr) begin
      cell0 = slot * 64 + bit_index;
      return 1;
    end
    case (decoder_q[addr])
      KIND_AF_NONE: return 0;
      KIND_AF_SHARED: cell0 = other_q[addr] * 64 + bit_index;
      KIND_AF_EXTRA: begin
        cell1 = other_q[addr] * 64 + bit_index;
        return 2;
      end
      default: ;
    endcase
    return 1;
  endfunction

  function automatic bit fast_path(int addr, int slot);
    if (slot == addr && decoder_q[addr] != KIND_NONE) begin
      return 1'b0;
    end
    return !hot_q[slot] && !(io_bit() >= 0 && hot_io_q[slot]);
  endfunction

  // Fault effects
  function automatic void hold_state();
    foreach (faults_q[i]) begin
      if (faults_q[i].kind == KIND_CFST && cell_value(faults_q[i].cell_id) == faults_q[i].state[0])
      begin
        force_cell(faults_q[i].victim, faults_q[i].value[0]);
      end
    end
  endfunction

  function automatic void write_slow(int addr, int slot, logic [63:0] data, logic [63:0] mask);
    int event_cell[128];
    bit event_old[128];
    bit event_now[128];
    bit event_written[128];
    int count = 0;
    int cells[2];
    int routed;
    int stuck;

    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (mask[bit_index]) begin
        routed = route(addr, slot, bit_index, cells[0], cells[1]);
        for (int i = 0; i < routed; i++) begin
          stuck = stuck_value(cells[i]);
          event_cell[count] = cells[i];
          event_written[count] = data[bit_index];
          event_old[count] = cell_value(cells[i]);
          event_now[count] = data[bit_index];
          if (stuck >= 0) begin
            event_now[count] = bit'(stuck);
          end else if (data[bit_index] && !event_old[count] && has_fault(KIND_TF_UP, cells[i]))
          begin
            event_now[count] = 1'b0;
          end else if (!data[bit_index] && event_old[count] &&
                       has_fault(KIND_TF_DOWN, cells[i])) begin
            event_now[count] = 1'b1;
          end
          if (stuck < 0) begin
            raw_set(cells[i], event_now[count]);
          end
          count++;
        end
      end
    end

    // Coupling after the write, in list order
    foreach (faults_q[f]) begin
      for (int e = 0; e < count; e++) begin
        if (event_cell[e] == faults_q[f].cell_id) begin
          if (faults_q[f].kind == KIND_CFID && event_old[e] != event_now[e] &&
              event_now[e] == faults_q[f].state[0]) begin
            force_cell(faults_q[f].victim, faults_q[f].value[0]);
          end else if (faults_q[f].kind == KIND_CFWD && event_written[e] == event_old[e] &&
                       event_written[e] == faults_q[f].state[0]) begin
            force_cell(faults_q[f].victim, !cell_value(faults_q[f].victim));
          end
        end
      end
    end

    hold_state();
  endfunction

  function automatic logic [63:0] read_slow(int addr, int slot);
    logic [63:0] word = '0;
    int cells[2];
    int routed;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      routed = route(addr, slot, bit_index, cells[0], cells[1]);
      if (routed > 0) begin
        word[bit_index] = cell_value(cells[0]);
      end
      if (routed == 2) begin
        word[bit_index] = word[bit_index] & cell_value(cells[1]);
      end
    end
    return word;
  endfunction

  function automatic void write_word(int addr, logic [63:0] data, logic [63:0] mask);
    int slot = word_slot(addr);
    int io = io_bit();
    logic [63:0] written = mask & WIDTH_MASK;
    if (!fast_path(addr, slot)) begin
      write_slow(addr, slot, data, written);
      return;
    end
    if (io >= 0 && written[io]) begin
      io_q[slot] = data[io];
      written[io] = 1'b0;
    end
    data_q[slot] = (data_q[slot] & ~written) | (data & written);
  endfunction

  function automatic logic [63:0] read_word(int addr);
    int slot = word_slot(addr);
    int io = io_bit();
    logic [63:0] word;
    if (!fast_path(addr, slot)) begin
      return read_slow(addr, slot);
    end
    word = data_q[slot] & WIDTH_MASK;
    if (io >= 0) begin
      word[io] = io_q[slot];
    end
    return word;
  endfunction

  // A retention cell decays once the macro has been idle for its hold time, counted from the
  // last access or poke, or from the fault's load if that is later. The decay comes before the
  // access of the cycle in which the hold time is reached.
  function automatic void retain();
    bit flipped = 1'b0;
    foreach (faults_q[i]) begin
      if (faults_q[i].kind == KIND_RET &&
          cycle_q - (last_access_q > faults_q[i].loaded ? last_access_q : faults_q[i].loaded) >=
          faults_q[i].hold &&
          stuck_value(faults_q[i].cell_id) < 0 &&
          raw_get(faults_q[i].cell_id) == faults_q[i].value[0]) begin
        raw_set(faults_q[i].cell_id, !faults_q[i].value[0]);
        flipped = 1'b1;
      end
    end
    if (flipped) begin
      hold_state();
    end
  endfunction

  // Macro port
  always @(posedge clk_i) begin
    cycle_q = cycle_q + 1;
    if (retention_count > 0) begin
      retain();
    end
    if (men_i) begin
      last_access_q = cycle_q;
    end
    if (men_i && wen_i && !ren_i) begin
      write_word(int'(addr_i) & (WORDS - 1), din_i, bm_i);
    end else if (men_i && ren_i && !wen_i) begin
      dout_o <= read_word(int'(addr_i) & (WORDS - 1));
    end
  end

  // Backdoor, straight to the array cells
  function automatic void poke(int addr, logic [63:0] data);
    data_q[addr&(WORDS-1)] = data & WIDTH_MASK;
    last_access_q = cycle_q;
  endfunction

  function automatic logic [63:0] peek(int addr);
    return data_q[addr&(WORDS-1)] & WIDTH_MASK;
  endfunction

  function automatic void clear_faults();
    faults_q.delete();
    retention_count = 0;
    foreach (hot_q[i]) begin
      hot_q[i] = 1'b0;
      hot_io_q[i] = 1'b0;
    end
    foreach (decoder_q[i]) begin
      decoder_q[i] = KIND_NONE;
    end
  endfunction

  // Fault list parsing
  function automatic bit parse_whole(string text, int limit, output longint value);
    int position = 0;
    int base = 10;
    int digit;
    byte character;
    value = 0;
    if (text.len() > 2 && text.getc(0) == "0" && (text.getc(1) == "x" || text.getc(1) == "X"))
    begin
      base = 16;
      position = 2;
    end
    if (position >= text.len()) begin
      return 1'b0;
    end
    for (int i = position; i < text.len(); i++) begin
      character = text.getc(i);
      if (character >= "0" && character <= "9") begin
        digit = int'(character) - int'("0");
      end else if (base == 16 && character >= "a" && character <= "f") begin
        digit = int'(character) - int'("a") + 10;
      end else if (base == 16 && character >= "A" && character <= "F") begin
        digit = int'(character) - int'("A") + 10;
      end else begin
        return 1'b0;
      end
      value = value * base + longint'(digit);
      if (value > longint'(limit)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void split(string text, byte separator, output string parts[$]);
    int start = 0;
    parts.delete();
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text.getc(i) == separator) begin
        parts.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  function automatic void tokenize(string line, output string tokens[$]);
    int start = -1;
    byte character;
    tokens.delete();
    for (int i = 0; i <= line.len(); i++) begin
      character = i < line.len() ? line.getc(i) : 8'h20;
      if (character == "#") begin
        break;
      end
      if (character == " " || character == 8'h09 || character == 8'h0A || character == 8'h0D)
      begin
        if (start >= 0) begin
          tokens.push_back(line.substr(start, i - 1));
        end
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
    if (start >= 0) begin
      tokens.push_back(line.substr(start, line.len() - 1));
    end
  endfunction

  // A cell is ADDR.BIT in the array, sK.COL.BIT in spare row K, io.ADDR or io.sK.COL in the
  // spare I/O column. Lines of other memories are checked against the widest geometry.
  function automatic bit parse_cell(string token, bit own, output int cell_id);
    string parts[$];
    longint spare;
    longint column;
    longint addr;
    longint bit_index;
    int words = own ? WORDS : MAX_WORDS;
    int cols = own ? COLS : MAX_COLS;
    int width = own ? WIDTH : 64;
    int slot;
    bit is_io = 1'b0;
    cell_id = 0;
    split(token, ".", parts);
    if (parts[0] == "io") begin
      is_io = 1'b1;
      void'(parts.pop_front());
    end
    if (parts.size() == 0) begin
      return 1'b0;
    end
    if (parts[0].len() > 0 && parts[0].getc(0) == "s") begin
      if (parts.size() < 2 || !parse_whole(parts[0].substr(1, parts[0].len() - 1), 1, spare) ||
          !parse_whole(parts[1], cols - 1, column)) begin
        return 1'b0;
      end
      slot = (own ? WORDS : MAX_WORDS) + int'(spare) * cols + int'(column);
      void'(parts.pop_front());
      void'(parts.pop_front());
    end else begin
      if (!parse_whole(parts[0], words - 1, addr)) begin
        return 1'b0;
      end
      slot = int'(addr);
      void'(parts.pop_front());
    end
    if (is_io) begin
      cell_id = IO_BASE + slot;
      return parts.size() == 0;
    end
    if (parts.size() != 1 || !parse_whole(parts[0], width - 1, bit_index)) begin
      return 1'b0;
    end
    cell_id = slot * 64 + int'(bit_index);
    return 1'b1;
  endfunction

  function automatic string parse_line(string tokens[$], output fault_t fault);
    longint number;
    longint other;
    int fields;
    bit own;
    fault = '{default: 0};
    if (tokens.size() < 2 || !parse_whole(tokens[0], 15, number)) begin
      return "expected a memory index 0 to 15 and a fault kind";
    end
    fault.mem = int'(number);
    own = fault.mem == MEM_INDEX;

    fault.kind = KIND_NONE;
    foreach (KIND_NAMES[k]) begin
      if (tokens[1] == KIND_NAMES[k]) begin
        fault.kind = k;
        fields = KIND_FIELDS[k];
      end
    end
    if (fault.kind == KIND_NONE) begin
      return "unknown fault kind";
    end
    if (tokens.size() != 2 + fields) begin
      return "wrong number of fields for this kind";
    end

    case (fault.kind)
      KIND_AF_NONE, KIND_AF_EXTRA, KIND_AF_SHARED: begin
        if (!parse_whole(tokens[2], (own ? WORDS : MAX_WORDS) - 1, number)) begin
          return "bad field";
        end
        fault.cell_id = int'(number);
        if (fault.kind != KIND_AF_NONE) begin
          if (!parse_whole(tokens[3], (own ? WORDS : MAX_WORDS) - 1, other)) begin
            return "bad field";
          end
          if (other == number) begin
            return "a decoder fault names two different addresses";
          end
          fault.victim = int'(other);
        end
      end
      KIND_CFID: begin
        if (!parse_cell(tokens[2], own, fault.cell_id) ||
            !parse_cell(tokens[4], own, fault.victim) || !parse_whole(tokens[5], 1, number)) begin
          return "bad field";
        end
        if (tokens[3] != "up" && tokens[3] != "down") begin
          return "the transition is up or down";
        end
        fault.state = int'(tokens[3] == "up");
        fault.value = int'(number);
        if (fault.cell_id == fault.victim) begin
          return "aggressor and victim are the same cell";
        end
      end
      KIND_CFST: begin
        if (!parse_cell(tokens[2], own, fault.cell_id) || !parse_whole(tokens[3], 1, number) ||
            !parse_cell(tokens[4], own, fault.victim) || !parse_whole(tokens[5], 1, other)) begin
          return "bad field";
        end
        fault.state = int'(number);
        fault.value = int'(other);
        if (fault.cell_id == fault.victim) begin
          return "aggressor and victim are the same cell";
        end
      end
      KIND_CFWD: begin
        if (!parse_cell(tokens[2], own, fault.cell_id) || !parse_whole(tokens[3], 1, number) ||
            !parse_cell(tokens[4], own, fault.victim)) begin
          return "bad field";
        end
        fault.state = int'(number);
      end
      KIND_RET: begin
        if (!parse_cell(tokens[2], own, fault.cell_id) || !parse_whole(tokens[3], 1, number) ||
            !parse_whole(tokens[4], 32'h7FFF_FFFF, fault.hold) || fault.hold < 1) begin
          return "bad field";
        end
        fault.value = int'(number);
      end
      default: begin
        if (!parse_cell(tokens[2], own, fault.cell_id)) begin
          return "bad field";
        end
      end
    endcase
    return "";
  endfunction

  function automatic void mark_hot(int cell_id);
    if (cell_id >= IO_BASE) begin
      hot_io_q[cell_id-IO_BASE] = 1'b1;
    end else begin
      hot_q[cell_id>>6] = 1'b1;
    end
  endfunction

  // Every line is checked, and only the lines of this memory are kept. Lists add up.
  function automatic void load_faults(string path);
    int file;
    int line_number = 0;
    string line;
    string tokens[$];
    string reason;
    fault_t fault;
    fault_t own_faults[$];

    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "ol_mem_model %0d: cannot open %s", MEM_INDEX, path);
    end
    while ($fgets(line, file) > 0) begin
      line_number++;
      tokenize(line, tokens);
      if (tokens.size() > 0) begin
        reason = parse_line(tokens, fault);
        if (reason != "") begin
          $fatal(1, "ol_mem_model %0d: %s:%0d: %s", MEM_INDEX, path, line_number, reason);
        end
        if (fault.mem == MEM_INDEX) begin
          own_faults.push_back(fault);
        end
      end
    end
    $fclose(file);

    foreach (own_faults[i]) begin
      if (own_faults[i].kind == KIND_SA0 || own_faults[i].kind == KIND_SA1) begin
        if (stuck_value(own_faults[i].cell_id) >= 0) begin
          $fatal(1, "ol_mem_model %0d: %s: two stuck-at faults on one cell", MEM_INDEX, path);
        end
      end else if (own_faults[i].kind >= KIND_AF_NONE && own_faults[i].kind <= KIND_AF_SHARED) begin
        if (decoder_q[own_faults[i].cell_id] != KIND_NONE) begin
          $fatal(1, "ol_mem_model %0d: %s: two decoder faults on address 0x%0h", MEM_INDEX, path,
                 own_faults[i].cell_id);
        end
        decoder_q[own_faults[i].cell_id] = own_faults[i].kind;
        other_q[own_faults[i].cell_id] = own_faults[i].victim;
      end
      if (own_faults[i].kind < KIND_AF_NONE || own_faults[i].kind > KIND_AF_SHARED) begin
        mark_hot(own_faults[i].cell_id);
      end
      if (own_faults[i].kind == KIND_CFID || own_faults[i].kind == KIND_CFST ||
          own_faults[i].kind == KIND_CFWD) begin
        mark_hot(own_faults[i].victim);
      end
      if (own_faults[i].kind == KIND_RET) begin
        own_faults[i].loaded = cycle_q;
        retention_count++;
      end
      faults_q.push_back(own_faults[i]);
    end
  endfunction

  // Port use
  assert property (@(posedge clk_i) !(wen_i && ren_i) && men_i == (wen_i || ren_i))
  else $error("ol_mem_model %0d: men %b, wen %b, ren %b", MEM_INDEX, men_i, wen_i, ren_i);

endmodule
