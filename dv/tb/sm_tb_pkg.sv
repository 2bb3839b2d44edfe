// Case-directory parsing and helpers shared by the benches
package sm_tb_pkg;

  typedef struct {
    int unsigned addr;
    bit [31:0]   data;
  } reg_write_t;

  typedef struct {
    longint unsigned word;
    bit [31:0]       data;
    bit [31:0]       mask;
  } check_word_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } window_t;

  // register offsets
  localparam int unsigned REG_ID = 'h0000;
  localparam int unsigned REG_BUILD = 'h0004;
  localparam int unsigned REG_CTRL = 'h0008;
  localparam int unsigned REG_STATUS = 'h000C;
  localparam int unsigned REG_IRQ_STATUS = 'h0010;
  localparam int unsigned REG_IRQ_ENABLE = 'h0014;
  localparam int unsigned REG_ERR_INFO = 'h0018;
  localparam int unsigned REG_ERR_ADDR_LO = 'h0020;
  localparam int unsigned REG_ERR_ADDR_HI = 'h0024;
  localparam int unsigned REG_CMD_BASE_LO = 'h0040;
  localparam int unsigned REG_CMD_BASE_HI = 'h0044;
  localparam int unsigned REG_CMD_LOG2SIZE = 'h0048;
  localparam int unsigned REG_CMD_TAIL = 'h004C;
  localparam int unsigned REG_CMD_HEAD = 'h0050;
  localparam int unsigned REG_CPL_BASE_LO = 'h0060;
  localparam int unsigned REG_CPL_BASE_HI = 'h0064;
  localparam int unsigned REG_CPL_LOG2SIZE = 'h0068;
  localparam int unsigned REG_CPL_HEAD = 'h006C;
  localparam int unsigned REG_CPL_TAIL = 'h0070;
  localparam int unsigned REG_WS_BASE_LO = 'h0080;
  localparam int unsigned REG_WS_BASE_HI = 'h0084;
  localparam int unsigned REG_SET = 'h0100;
  localparam int unsigned REG_PRIME = 'h0400;
  localparam int unsigned REG_CONST = 'h8000;
  localparam int unsigned SET_STRIDE = 32;
  localparam int unsigned PRIME_STRIDE = 32;

  localparam bit [31:0] ID_VALUE = 32'h534D_0100;
  localparam bit [31:0] ROT_ID_VALUE = 32'h5352_0100;

  // register fields
  localparam bit [31:0] CTRL_ENABLE = 32'h1;
  localparam bit [31:0] CTRL_RESUME = 32'h2;
  localparam bit [31:0] CTRL_FATAL_CLEAR = 32'h4;
  localparam bit [31:0] STATUS_ACTIVE = 32'h1;
  localparam bit [31:0] STATUS_RUNNING = 32'h2;
  localparam bit [31:0] STATUS_HALTED = 32'h4;
  localparam bit [31:0] STATUS_FATAL = 32'h8;
  localparam bit [31:0] IRQ_RECORD = 32'h1;
  localparam bit [31:0] IRQ_HALT = 32'h2;
  localparam bit [31:0] IRQ_FATAL = 32'h4;

  localparam bit [1:0] RESP_OKAY = 2'd0;
  localparam bit [1:0] RESP_SLVERR = 2'd2;
  localparam bit [1:0] RESP_DECERR = 2'd3;

  localparam int unsigned OP_MUL = 1;
  localparam int unsigned OP_MUL_RELIN = 2;
  localparam int unsigned OP_ROTATE = 3;
  localparam int unsigned OP_CONJ = 4;
  localparam int unsigned OP_GALOIS = 5;

  localparam int unsigned RECORD_DONE = 0;
  localparam int unsigned RECORD_AXI_ERROR = 1;
  localparam int unsigned RECORD_BAD_PARAM = 2;

  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned RECORD_BYTES = 32;

  function automatic bit is_space(byte c);
    return c == " " || c == "\t" || c == "\n" || c == "\r";
  endfunction

  function automatic void split(string line, ref string tokens[$]);
    int start;
    tokens.delete();
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || is_space(line[i])) begin
        if (start >= 0) tokens.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic bit parse_hex(string text, output longint unsigned value);
    int first;
    value = 0;
    first = 0;
    if (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X")) first = 2;
    if (text.len() <= first) return 0;
    for (int i = first; i < text.len(); i++) begin
      byte c;
      longint unsigned digit;
      c = text[i];
      if (c >= "0" && c <= "9") digit = longint'(c - "0");
      else if (c >= "a" && c <= "f") digit = longint'(c - "a" + 10);
      else if (c >= "A" && c <= "F") digit = longint'(c - "A" + 10);
      else if (c == "_") continue;
      else return 0;
      value = (value << 4) | digit;
    end
    return 1;
  endfunction

  function automatic bit parse_dec(string text, output longint unsigned value);
    value = 0;
    if (text.len() == 0) return 0;
    for (int i = 0; i < text.len(); i++) begin
      byte c;
      c = text[i];
      if (c < "0" || c > "9") return 0;
      value = value * 10 + longint'(c - "0");
    end
    return 1;
  endfunction

  function automatic string join_path(string dir, string name);
    if (name.len() > 0 && name[0] == "/") return name;
    return {dir, "/", name};
  endfunction

  // bytes [lo, lo + size) against [window.lo, window.hi)
  function automatic bit overlaps(longint unsigned lo, longint unsigned size, window_t window);
    return lo < window.hi && window.lo < lo + size;
  endfunction

  function automatic bit inside_window(longint unsigned lo, longint unsigned size, window_t window);
    return lo >= window.lo && lo + size <= window.hi;
  endfunction

  // Loads one check file. Returns an empty string or the reason it failed.
  function automatic string read_check_file(string file, ref check_word_t words[$]);
    int fd;
    int line_number;
    string line;
    string tokens[$];
    words.delete();
    fd = $fopen(file, "r");
    if (fd == 0) return $sformatf("cannot open %s", file);
    line_number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      check_word_t entry;
      longint unsigned word, data, mask;
      line_number++;
      split(line, tokens);
      if (tokens.size() == 0 || tokens[0][0] == "#") continue;
      if (tokens.size() != 3 || !parse_hex(
              tokens[0], word
          ) || !parse_hex(
              tokens[1], data
          ) || !parse_hex(
              tokens[2], mask
          )) begin
        $fclose(fd);
        return $sformatf("%s:%0d: expected WORD DATA MASK", file, line_number);
      end
      entry.word = word;
      entry.data = data[31:0];
      entry.mask = mask[31:0];
      words.push_back(entry);
    end
    $fclose(fd);
    return "";
  endfunction

  class case_data;
    string dir;
    longint unsigned cfg[string];
    window_t wr_windows[$];
    reg_write_t regs[$];
    string ops[$];

    function new(string directory);
      dir = directory;
    endfunction

    function string path(string name);
      return join_path(dir, name);
    endfunction

    function longint unsigned get(string key, longint unsigned fallback);
      if (cfg.exists(key)) return cfg[key];
      return fallback;
    endfunction

    function bit has(string key);
      return cfg.exists(key) != 0;
    endfunction

    // Returns an empty string or the reason the case could not be read.
    function string load();
      string reason;
      reason = load_cfg();
      if (reason != "") return reason;
      reason = load_regs();
      if (reason != "") return reason;
      return load_ops();
    endfunction

    function string load_cfg();
      int fd;
      int line_number;
      string line;
      string tokens[$];
      fd = $fopen(path("case.cfg"), "r");
      if (fd == 0) return $sformatf("cannot open %s", path("case.cfg"));
      line_number = 0;
      while ($fgets(
          line, fd
      ) != 0) begin
        string key;
        bit is_hex;
        line_number++;
        split(line, tokens);
        if (tokens.size() == 0 || tokens[0][0] == "#") continue;
        key = tokens[0];
        is_hex = key.len() > 4 && key.substr(key.len() - 4, key.len() - 1) == "_hex";
        if (key == "wr_window_hex") begin
          window_t window;
          longint unsigned lo, hi;
          if (tokens.size() != 3 || !parse_hex(tokens[1], lo) || !parse_hex(tokens[2], hi)) begin
            $fclose(fd);
            return $sformatf("case.cfg:%0d: expected wr_window_hex LO HI", line_number);
          end
          window.lo = lo;
          window.hi = hi;
          wr_windows.push_back(window);
        end else if (tokens.size() >= 2) begin
          longint unsigned value;
          bit ok;
          ok = is_hex ? parse_hex(tokens[1], value) : parse_dec(tokens[1], value);
          // keys we do not know may carry text, so only ours must parse
          if (ok) cfg[key] = value;
          else if (key inside {"logn", "l", "k", "dnum", "t", "timeout_cycles", "mem_words_log2",
                               "n_commands", "butterfly_bound"}) begin
            $fclose(fd);
            return $sformatf("case.cfg:%0d: bad value for %s", line_number, key);
          end
        end
      end
      $fclose(fd);
      return "";
    endfunction

    function string load_regs();
      int fd;
      int line_number;
      string line;
      string tokens[$];
      fd = $fopen(path("regs.hex"), "r");
      if (fd == 0) return $sformatf("cannot open %s", path("regs.hex"));
      line_number = 0;
      while ($fgets(
          line, fd
      ) != 0) begin
        reg_write_t entry;
        longint unsigned addr, data;
        line_number++;
        split(line, tokens);
        if (tokens.size() == 0 || tokens[0][0] == "#") continue;
        if (tokens.size() != 2 || !parse_hex(tokens[0], addr) || !parse_hex(tokens[1], data)) begin
          $fclose(fd);
          return $sformatf("regs.hex:%0d: expected AAAA DDDDDDDD", line_number);
        end
        entry.addr = int'(addr);
        entry.data = data[31:0];
        regs.push_back(entry);
      end
      $fclose(fd);
      return "";
    endfunction

    function string load_ops();
      int fd;
      string line;
      string tokens[$];
      fd = $fopen(path("ops.txt"), "r");
      if (fd == 0) return $sformatf("cannot open %s", path("ops.txt"));
      while ($fgets(
          line, fd
      ) != 0) begin
        split(line, tokens);
        if (tokens.size() == 0 || tokens[0][0] == "#") continue;
        ops.push_back(line);
      end
      $fclose(fd);
      return "";
    endfunction
  endclass

endpackage
