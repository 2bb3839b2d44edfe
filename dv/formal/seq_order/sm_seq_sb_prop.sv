// Scoreboard and workspace ready bits of sm_seq at a reduced size, with a
// free program, free issue choice and completions in any order.
module sm_seq_sb_prop #(
    parameter SLOTS = 2,
    parameter CNT_BITS = 3,
    parameter LIMB_BITS = 2
) (
    input clk,

    // append in program order
    input                 app_valid,
    input [          1:0] app_kind,
    input [    SLOTS-1:0] app_rd,
    input [    SLOTS-1:0] app_wr,
    input                 app_limb_rd,
    input [LIMB_BITS-1:0] app_rd_lo,
    input [LIMB_BITS-1:0] app_rd_hi,
    input                 app_limb_wr,
    input [LIMB_BITS-1:0] app_wr_lo,
    input [LIMB_BITS-1:0] app_wr_hi,

    // dependency test, issue and completion of chosen entries
    input       test_valid,
    input [1:0] test_entry,
    input       issue_valid,
    input [1:0] issue_entry,
    input       xfer_done,
    input [1:0] xfer_entry,
    input       col_done,
    input [1:0] col_entry,
    input       unit_done,
    input [1:0] unit_entry,

    // start of the next command, once everything has retired
    input clear
);

  localparam LIMBS = 1 << LIMB_BITS;

  // Passes appended and not yet retired. Entries are indexed modulo the
  // window, so it is a power of two, and it stays below 2^CNT_BITS.
  localparam IW = 2;
  localparam WINDOW = 1 << IW;

  // Kinds as sm_seq_issue sees them: a limb transfer tests and sets one
  // limb, a column pass a range and no slot, a unit pass slots only.
  localparam [1:0] KIND_XFER = 2'd0;
  localparam [1:0] KIND_COL = 2'd1;
  localparam [1:0] KIND_UNIT = 2'd2;

  reg init_reg = 1'b0;
  reg rst_n_reg = 1'b0;

  always @(posedge clk) begin
    init_reg  <= 1'b1;
    rst_n_reg <= init_reg;
  end

  // window of appended passes, oldest at head_reg
  reg [          1:0] e_kind     [0:WINDOW-1];
  reg [    SLOTS-1:0] e_rd       [0:WINDOW-1];
  reg [    SLOTS-1:0] e_wr       [0:WINDOW-1];
  reg                 e_limb_rd  [0:WINDOW-1];
  reg [LIMB_BITS-1:0] e_rd_lo    [0:WINDOW-1];
  reg [LIMB_BITS-1:0] e_rd_hi    [0:WINDOW-1];
  reg                 e_limb_wr  [0:WINDOW-1];
  reg [LIMB_BITS-1:0] e_wr_lo    [0:WINDOW-1];
  reg [LIMB_BITS-1:0] e_wr_hi    [0:WINDOW-1];
  reg [SLOTS*CNT_BITS-1:0] e_copy_w[0:WINDOW-1];
  reg [SLOTS*CNT_BITS-1:0] e_copy_r[0:WINDOW-1];
  reg [   WINDOW-1:0] e_tested_reg;
  reg [   WINDOW-1:0] e_issued_reg;
  reg [   WINDOW-1:0] e_done_reg;
  reg [       IW-1:0] head_reg;
  reg [         IW:0] count_reg;
  reg [    LIMBS-1:0] written_reg;

  wire [SLOTS*CNT_BITS-1:0] wr_app;
  wire [SLOTS*CNT_BITS-1:0] rd_app;
  wire [SLOTS*CNT_BITS-1:0] wr_cmp;
  wire [SLOTS*CNT_BITS-1:0] rd_cmp;
  wire [       LIMBS-1:0] ready;
  wire                    one_ok;
  wire                    range_ok;

  function automatic in_window;
    input [IW-1:0] entry;
    input [IW-1:0] head;
    input [IW:0] count;
    begin
      in_window = {1'b0, entry - head} < count;
    end
  endfunction

  wire [IW-1:0] tail = head_reg + count_reg[IW-1:0];
  wire append = app_valid && count_reg < WINDOW;

  // program contract: slot masks by kind, ranges not empty, and every limb
  // written once per command
  always @(*) begin
    if (app_valid) begin
      assume (app_kind != 2'd3);
      if (app_kind == KIND_COL) begin
        assume (app_rd == {SLOTS{1'b0}} && app_wr == {SLOTS{1'b0}});
        assume (!app_limb_rd || app_rd_lo < app_rd_hi);
        assume (!app_limb_wr || app_wr_lo < app_wr_hi);
      end
      if (app_kind == KIND_UNIT) begin
        assume (!app_limb_rd && !app_limb_wr);
      end
      if (app_limb_wr) begin
        if (app_kind == KIND_XFER) begin
          assume (!written_reg[app_wr_lo]);
        end else begin
          assume ((written_reg & f_range(app_wr_lo, app_wr_hi)) == {LIMBS{1'b0}});
        end
      end
    end
  end

  function automatic [LIMBS-1:0] f_range;
    input [LIMB_BITS-1:0] lo;
    input [LIMB_BITS-1:0] hi;
    integer i;
    begin
      for (i = 0; i < LIMBS; i = i + 1) begin
        f_range[i] = i >= lo && i < hi;
      end
    end
  endfunction

  function automatic [LIMBS-1:0] f_limbs_wr;
    input [IW-1:0] entry;
    begin
      f_limbs_wr = {LIMBS{1'b0}};
      if (e_limb_wr[entry]) begin
        f_limbs_wr = e_kind[entry] == KIND_XFER ? ({{(LIMBS - 1) {1'b0}}, 1'b1} << e_wr_lo[entry]) :
            f_range(e_wr_lo[entry], e_wr_hi[entry]);
      end
    end
  endfunction

  function automatic [LIMBS-1:0] f_limbs_rd;
    input [IW-1:0] entry;
    begin
      f_limbs_rd = {LIMBS{1'b0}};
      if (e_limb_rd[entry]) begin
        f_limbs_rd = e_kind[entry] == KIND_XFER ? ({{(LIMBS - 1) {1'b0}}, 1'b1} << e_rd_lo[entry]) :
            f_range(e_rd_lo[entry], e_rd_hi[entry]);
      end
    end
  endfunction

  // the dependency test of sm_seq_issue on one entry
  reg test_ok;
  integer s;
  always @(*) begin
    test_ok = 1'b1;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if ((e_rd[test_entry][s] || e_wr[test_entry][s]) &&
          wr_cmp[s*CNT_BITS+:CNT_BITS] != e_copy_w[test_entry][s*CNT_BITS+:CNT_BITS]) begin
        test_ok = 1'b0;
      end
      if (e_wr[test_entry][s] &&
          rd_cmp[s*CNT_BITS+:CNT_BITS] != e_copy_r[test_entry][s*CNT_BITS+:CNT_BITS]) begin
        test_ok = 1'b0;
      end
    end
    if (e_limb_rd[test_entry]) begin
      if (e_kind[test_entry] == KIND_XFER && !one_ok) test_ok = 1'b0;
      if (e_kind[test_entry] == KIND_COL && !range_ok) test_ok = 1'b0;
    end
  end

  // choices the environment may make this cycle
  wire test_now = test_valid && in_window(test_entry, head_reg, count_reg) &&
                  !e_tested_reg[test_entry] && test_ok;
  wire issue_now = issue_valid && in_window(issue_entry, head_reg, count_reg) &&
                   e_tested_reg[issue_entry] && !e_issued_reg[issue_entry];
  wire xfer_now = xfer_done && in_window(xfer_entry, head_reg, count_reg) &&
                  e_issued_reg[xfer_entry] && !e_done_reg[xfer_entry] &&
                  e_kind[xfer_entry] == KIND_XFER;
  wire col_now = col_done && in_window(col_entry, head_reg, count_reg) &&
                 e_issued_reg[col_entry] && !e_done_reg[col_entry] &&
                 e_kind[col_entry] == KIND_COL;
  wire unit_now = unit_done && in_window(unit_entry, head_reg, count_reg) &&
                  e_issued_reg[unit_entry] && !e_done_reg[unit_entry] &&
                  e_kind[unit_entry] == KIND_UNIT;
  wire retire = count_reg != 0 && e_done_reg[head_reg];
  wire clear_now = clear && count_reg == 0;

  // completions per slot, at most one per kind in a cycle
  reg [SLOTS*2-1:0] done_wr;
  reg [SLOTS*2-1:0] done_rd;
  integer d;
  always @(*) begin
    for (d = 0; d < SLOTS; d = d + 1) begin
      done_wr[2*d+:2] = {1'b0, xfer_now && e_wr[xfer_entry][d]} +
                        {1'b0, unit_now && e_wr[unit_entry][d]};
      done_rd[2*d+:2] = {1'b0, xfer_now && e_rd[xfer_entry][d]} +
                        {1'b0, unit_now && e_rd[unit_entry][d]};
    end
  end

  sm_seq_sb #(
      .SLOTS_USED(SLOTS),
      .CNT_BITS  (CNT_BITS)
  ) u_sb (
      .clk        (clk),
      .rst_n      (rst_n_reg),
      .clear      (clear_now),
      .app_valid  (append),
      .app_rd_mask(app_rd),
      .app_wr_mask(app_wr),
      .done_wr    (done_wr),
      .done_rd    (done_rd),
      .wr_app     (wr_app),
      .rd_app     (rd_app),
      .wr_cmp     (wr_cmp),
      .rd_cmp     (rd_cmp)
  );

  sm_seq_ready #(
      .LIMBS    (LIMBS),
      .LIMB_BITS(LIMB_BITS)
  ) u_ready (
      .clk          (clk),
      .rst_n        (rst_n_reg),
      .clear        (clear_now),
      .set_one      (xfer_now && e_limb_wr[xfer_entry]),
      .set_one_limb (e_wr_lo[xfer_entry]),
      .set_range    (col_now && e_limb_wr[col_entry]),
      .set_lo       (e_wr_lo[col_entry]),
      .set_hi       (e_wr_hi[col_entry]),
      .test_one_limb(e_rd_lo[test_entry]),
      .test_one_ok  (one_ok),
      .test_lo      (e_rd_lo[test_entry]),
      .test_hi      (e_rd_hi[test_entry]),
      .test_range_ok(range_ok),
      .ready        (ready)
  );

  integer e;
  always @(posedge clk) begin
    if (!rst_n_reg || clear_now) begin
      head_reg     <= {IW{1'b0}};
      count_reg    <= {(IW + 1) {1'b0}};
      written_reg  <= {LIMBS{1'b0}};
      e_tested_reg <= {WINDOW{1'b0}};
      e_issued_reg <= {WINDOW{1'b0}};
      e_done_reg   <= {WINDOW{1'b0}};
    end else begin
      if (append) begin
        e_kind[tail]       <= app_kind;
        e_rd[tail]         <= app_rd;
        e_wr[tail]         <= app_wr;
        e_limb_rd[tail]    <= app_limb_rd;
        e_rd_lo[tail]      <= app_rd_lo;
        e_rd_hi[tail]      <= app_kind == KIND_XFER ? app_rd_lo + 1'b1 : app_rd_hi;
        e_limb_wr[tail]    <= app_limb_wr;
        e_wr_lo[tail]      <= app_wr_lo;
        e_wr_hi[tail]      <= app_kind == KIND_XFER ? app_wr_lo + 1'b1 : app_wr_hi;
        e_copy_w[tail]     <= wr_app;
        e_copy_r[tail]     <= rd_app;
        e_tested_reg[tail] <= 1'b0;
        e_issued_reg[tail] <= 1'b0;
        e_done_reg[tail]   <= 1'b0;
        if (app_limb_wr) begin
          written_reg <= written_reg | (app_kind == KIND_XFER ?
              ({{(LIMBS - 1) {1'b0}}, 1'b1} << app_wr_lo) : f_range(app_wr_lo, app_wr_hi));
        end
      end
      if (test_now) e_tested_reg[test_entry] <= 1'b1;
      if (issue_now) e_issued_reg[issue_entry] <= 1'b1;
      if (xfer_now) e_done_reg[xfer_entry] <= 1'b1;
      if (col_now) e_done_reg[col_entry] <= 1'b1;
      if (unit_now) e_done_reg[unit_entry] <= 1'b1;
      head_reg  <= head_reg + {{(IW - 1) {1'b0}}, retire};
      count_reg <= count_reg + {{IW{1'b0}}, append} - {{IW{1'b0}}, retire};
    end
  end

  // At issue, every older pass that writes a slot the pass touches, reads a
  // slot it writes, or writes a workspace limb it reads has completed.
  reg          older;
  reg [IW-1:0] f;
  always @(*) begin
    if (rst_n_reg && issue_now) begin
      for (e = 0; e < WINDOW; e = e + 1) begin
        f = e[IW-1:0];
        older = in_window(f, head_reg, count_reg) && (f - head_reg) < (issue_entry - head_reg);
        if (older && !e_done_reg[f]) begin
          assert ((e_wr[f] & (e_rd[issue_entry] | e_wr[issue_entry])) == {SLOTS{1'b0}});
          assert ((e_rd[f] & e_wr[issue_entry]) == {SLOTS{1'b0}});
          assert ((f_limbs_wr(f) & f_limbs_rd(issue_entry)) == {LIMBS{1'b0}});
        end
      end
    end
  end

  // Invariants that make the property inductive, proven with it. The
  // counters equal the open and completed passes of the window modulo
  // 2^CNT_BITS, a tested pass is younger than every conflicting pass that
  // is still open, and an open limb writer holds its limb not ready.
  function automatic conflict;
    input [IW-1:0] old;
    input [IW-1:0] young;
    begin
      conflict = (e_wr[old] & (e_rd[young] | e_wr[young])) != {SLOTS{1'b0}} ||
          (e_rd[old] & e_wr[young]) != {SLOTS{1'b0}} ||
          (f_limbs_wr(old) & f_limbs_rd(young)) != {LIMBS{1'b0}};
    end
  endfunction

  integer a;
  integer b;
  integer k;
  reg [IW-1:0] x;
  reg [IW-1:0] y;
  reg [CNT_BITS-1:0] open_w;
  reg [CNT_BITS-1:0] open_r;
  reg [CNT_BITS-1:0] before_w;
  reg [CNT_BITS-1:0] before_r;
  reg [CNT_BITS-1:0] after_w;
  reg [CNT_BITS-1:0] after_r;
  reg x_in;
  reg y_in;

  always @(*) begin
    if (rst_n_reg) begin
      assert (count_reg <= WINDOW);
      for (k = 0; k < SLOTS; k = k + 1) begin
        open_w = {CNT_BITS{1'b0}};
        open_r = {CNT_BITS{1'b0}};
        for (a = 0; a < WINDOW; a = a + 1) begin
          x = a[IW-1:0];
          if (in_window(x, head_reg, count_reg) && !e_done_reg[x]) begin
            open_w = open_w + e_wr[x][k];
            open_r = open_r + e_rd[x][k];
          end
        end
        assert (wr_app[k*CNT_BITS+:CNT_BITS] == wr_cmp[k*CNT_BITS+:CNT_BITS] + open_w);
        assert (rd_app[k*CNT_BITS+:CNT_BITS] == rd_cmp[k*CNT_BITS+:CNT_BITS] + open_r);
        for (a = 0; a < WINDOW; a = a + 1) begin
          x = a[IW-1:0];
          before_w = {CNT_BITS{1'b0}};
          before_r = {CNT_BITS{1'b0}};
          after_w = {CNT_BITS{1'b0}};
          after_r = {CNT_BITS{1'b0}};
          for (b = 0; b < WINDOW; b = b + 1) begin
            y = b[IW-1:0];
            if (in_window(y, head_reg, count_reg)) begin
              if ((y - head_reg) < (x - head_reg)) begin
                if (!e_done_reg[y]) begin
                  before_w = before_w + e_wr[y][k];
                  before_r = before_r + e_rd[y][k];
                end
              end else if (e_done_reg[y]) begin
                after_w = after_w + e_wr[y][k];
                after_r = after_r + e_rd[y][k];
              end
            end
          end
          if (in_window(x, head_reg, count_reg)) begin
            assert (e_copy_w[x][k*CNT_BITS+:CNT_BITS] + after_w ==
                    wr_cmp[k*CNT_BITS+:CNT_BITS] + before_w);
            assert (e_copy_r[x][k*CNT_BITS+:CNT_BITS] + after_r ==
                    rd_cmp[k*CNT_BITS+:CNT_BITS] + before_r);
          end
        end
      end
      for (a = 0; a < WINDOW; a = a + 1) begin
        x = a[IW-1:0];
        x_in = in_window(x, head_reg, count_reg);
        if (x_in) begin
          assert (!e_done_reg[x] || e_issued_reg[x]);
          assert (!e_issued_reg[x] || e_tested_reg[x]);
          assert ((f_limbs_wr(x) & ~written_reg) == {LIMBS{1'b0}});
          if (!e_done_reg[x]) begin
            assert ((f_limbs_wr(x) & ready) == {LIMBS{1'b0}});
          end
          assert (e_kind[x] != 2'd3);
          if (e_kind[x] == KIND_COL) begin
            assert (e_rd[x] == {SLOTS{1'b0}} && e_wr[x] == {SLOTS{1'b0}});
          end
          if (e_kind[x] == KIND_UNIT) begin
            assert (!e_limb_rd[x] && !e_limb_wr[x]);
          end
          if (e_kind[x] == KIND_XFER) begin
            assert (e_rd_hi[x] == e_rd_lo[x] + 1'b1 && e_wr_hi[x] == e_wr_lo[x] + 1'b1);
          end
        end
        for (b = 0; b < WINDOW; b = b + 1) begin
          y = b[IW-1:0];
          y_in = in_window(y, head_reg, count_reg);
          if (x_in && y_in && (x - head_reg) < (y - head_reg)) begin
            assert ((f_limbs_wr(x) & f_limbs_wr(y)) == {LIMBS{1'b0}});
            if (e_tested_reg[y] && conflict(x, y)) begin
              assert (e_done_reg[x]);
            end
          end
        end
      end
      assert ((ready & ~written_reg) == {LIMBS{1'b0}});
    end
  end

  // reachability: a slot and a limb read once their older writer completed
  integer c;
  reg [IW-1:0] g;
  reg seen_older;
  reg [WINDOW-1:0] slot_source;
  reg [WINDOW-1:0] limb_source;
  always @(*) begin
    for (c = 0; c < WINDOW; c = c + 1) begin
      g = c[IW-1:0];
      seen_older = in_window(g, head_reg, count_reg) && (g - head_reg) < (issue_entry - head_reg);
      slot_source[c] = seen_older && e_done_reg[g] &&
          (e_wr[g] & e_rd[issue_entry]) != {SLOTS{1'b0}};
      limb_source[c] = seen_older && e_done_reg[g] &&
          (f_limbs_wr(g) & f_limbs_rd(issue_entry)) != {LIMBS{1'b0}};
    end
    if (rst_n_reg) begin
      cover (issue_now && slot_source != {WINDOW{1'b0}} && count_reg == WINDOW[IW:0]);
      cover (issue_now && limb_source != {WINDOW{1'b0}} && e_kind[issue_entry] == KIND_COL);
      cover (issue_now && limb_source != {WINDOW{1'b0}} && e_kind[issue_entry] == KIND_XFER);
      cover (clear_now && ready != {LIMBS{1'b0}});
    end
  end

endmodule
