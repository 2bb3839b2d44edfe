// Gather of sm_auto at N = 2^LOGN_MAX against the automorphism, for every odd g.
module sm_auto_perm_prop #(
    parameter LOGN_MAX = 5,
    // invariants on the unit's registers that make the proof inductive
    parameter HELPERS  = 1,
    // cover goals instead of the proof
    parameter COVERS   = 0
) (
    input                clk,
    input                pass_valid,
    input  [        3:0] pass_src_slot,
    input  [        3:0] pass_dst_slot,
    input  [       31:0] pass_p,
    input  [ LOGN_MAX:0] pass_g,
    input  [ LOGN_MAX:0] pass_h,
    input                abort,
    input                sp_req_ready,
    input  [      255:0] sp_rd_data,
    // the tracked source coefficient, free but fixed for the run
    input  [LOGN_MAX-1:0] star
);

  localparam N = 1 << LOGN_MAX;
  localparam WORDS = N / 8;
  localparam WIDX_W = LOGN_MAX - 3;
  localparam INDEX_W = LOGN_MAX + 1;
  localparam COUNT_W = WIDX_W + 1;
  localparam [INDEX_W-1:0] MASK = {INDEX_W{1'b1}};
  localparam [COUNT_W-1:0] ALL_WORDS = WORDS;
  localparam LANES = 8;

  reg init_reg = 1'b0;
  reg rst_n_reg = 1'b0;

  always @(posedge clk) begin
    init_reg  <= 1'b1;
    rst_n_reg <= init_reg;
  end

  wire                pass_ready;
  wire                pass_done;
  wire                idle;
  wire                sp_req_valid;
  wire                sp_req_write;
  wire [         3:0] sp_req_slot;
  wire [  WIDX_W-1:0] sp_req_word;
  wire [       255:0] sp_req_wdata;
  wire                sp_rd_valid;

  sm_auto #(
      .LOGN_MAX(LOGN_MAX)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n_reg),
      .pass_valid   (pass_valid),
      .pass_ready   (pass_ready),
      .pass_src_slot(pass_src_slot),
      .pass_dst_slot(pass_dst_slot),
      .pass_logn    (LOGN_MAX[4:0]),
      .pass_p       (pass_p),
      .pass_h       (pass_h),
      .pass_done    (pass_done),
      .abort        (abort),
      .idle         (idle),
      .sp_req_valid (sp_req_valid),
      .sp_req_ready (sp_req_ready),
      .sp_req_write (sp_req_write),
      .sp_req_slot  (sp_req_slot),
      .sp_req_word  (sp_req_word),
      .sp_req_wdata (sp_req_wdata),
      .sp_rd_valid  (sp_rd_valid),
      .sp_rd_data   (sp_rd_data)
  );

  // scratchpad: read data three cycles after the grant, in order
  reg [       2:0] rd_valid_pipe;
  reg [WIDX_W-1:0] rd_word_pipe [0:2];

  wire grant = sp_req_valid && sp_req_ready;
  wire read_grant = grant && !sp_req_write;
  wire write_grant = grant && sp_req_write;
  wire accept = pass_valid && pass_ready;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      rd_valid_pipe <= 3'b000;
    end else begin
      rd_valid_pipe <= {rd_valid_pipe[1:0], read_grant};
    end
    rd_word_pipe[0] <= sp_req_word;
    rd_word_pipe[1] <= rd_word_pipe[0];
    rd_word_pipe[2] <= rd_word_pipe[1];
  end

  assign sp_rd_valid = rd_valid_pipe[2];

  // the pass as accepted and its progress
  reg                pass_open;
  reg [INDEX_W-1:0]  g_q;
  reg [INDEX_W-1:0]  h_q;
  reg [       31:0]  p_q;
  reg [        3:0]  src_q;
  reg [        3:0]  dst_q;
  reg [COUNT_W-1:0]  rd_count;
  reg [COUNT_W-1:0]  ret_count;
  reg [COUNT_W-1:0]  issue_count;
  reg [COUNT_W-1:0]  wr_count;
  reg                last_grant_q;
  reg [       31:0]  star_value;
  reg                star_read;
  reg                star_hit_q;
  reg [LOGN_MAX-1:0] star_q;
  reg                abort_q;
  reg                idle_q;

  wire [     2:0] star_lane = star[2:0];
  wire [WIDX_W-1:0] star_word = star[LOGN_MAX-1:3];
  wire [31:0] returned_star = sp_rd_data[star_lane*32+:32];
  wire drain_issue = u_dut.drain_issue;
  wire [WIDX_W-1:0] star_ram_addr = u_dut.lane_addr[star_lane*WIDX_W+:WIDX_W];
  wire star_hit = drain_issue && star_ram_addr == star_word;

  always @(posedge clk) begin
    star_q  <= star;
    abort_q <= abort;
    idle_q  <= idle;
    if (!rst_n_reg || abort) begin
      pass_open <= 1'b0;
    end else if (accept) begin
      pass_open <= 1'b1;
    end else if (pass_done) begin
      pass_open <= 1'b0;
    end
    if (!rst_n_reg) begin
      last_grant_q <= 1'b0;
    end else begin
      last_grant_q <= write_grant && sp_req_word == WORDS - 1;
    end
    if (accept) begin
      g_q         <= pass_g;
      h_q         <= pass_h;
      p_q         <= pass_p;
      src_q       <= pass_src_slot;
      dst_q       <= pass_dst_slot;
      rd_count    <= {COUNT_W{1'b0}};
      ret_count   <= {COUNT_W{1'b0}};
      issue_count <= {COUNT_W{1'b0}};
      wr_count    <= {COUNT_W{1'b0}};
      star_read   <= 1'b0;
      star_hit_q  <= 1'b0;
    end else begin
      if (read_grant) begin
        rd_count <= rd_count + 1'b1;
      end
      if (sp_rd_valid && pass_open) begin
        ret_count <= ret_count + 1'b1;
        if (rd_word_pipe[2] == star_word) begin
          star_value <= returned_star;
        end
      end
      if (drain_issue) begin
        issue_count <= issue_count + 1'b1;
        star_hit_q  <= star_hit;
      end
      if (star_hit) begin
        star_read <= 1'b1;
      end
      if (write_grant) begin
        wr_count <= wr_count + 1'b1;
      end
    end
  end

  // Output lane j of word v is coefficient 8v + j, taken from e = (8v + j) h.
  // The word is one bit wider than a word index, so that the index registers
  // can be checked after the last drain read, when they have passed the limb.
  function automatic [INDEX_W-1:0] source_index;
    input [COUNT_W-1:0] word;
    input integer lane;
    input [INDEX_W-1:0] h;
    reg [INDEX_W-1:0] r;
    begin
      r = {word, lane[2:0]};
      source_index = (r * h) & MASK;
    end
  endfunction

  function automatic [31:0] signed_value;
    input [31:0] x;
    input negate;
    input [31:0] p;
    begin
      signed_value = (negate && x != 32'd0) ? p - x : x;
    end
  endfunction

  // the tracked coefficient, where the definition puts it in a word
  function automatic star_ok;
    input [WIDX_W-1:0] word;
    input [255:0] data;
    integer lane;
    reg [INDEX_W-1:0] e;
    begin
      star_ok = 1'b1;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        e = source_index({1'b0, word}, lane, h_q);
        if (e[LOGN_MAX-1:0] == star &&
            data[lane*32+:32] != signed_value(star_value, e[LOGN_MAX], p_q)) begin
          star_ok = 1'b0;
        end
      end
    end
  endfunction

  // output word that reads the tracked coefficient: r = star g mod N
  wire [LOGN_MAX-1:0] star_output = star * g_q[LOGN_MAX-1:0];
  wire [WIDX_W-1:0] star_output_word = star_output[LOGN_MAX-1:3];

  // environment
  always @(*) begin
    if (init_reg) begin
      assume (star == star_q);
    end
    assume (pass_g[0] && ((pass_g * pass_h) & MASK) == {{(INDEX_W - 1) {1'b0}}, 1'b1});
    if (rst_n_reg && abort_q && !idle_q) begin
      assume (abort);
    end
    // residues are below p
    if (sp_rd_valid && pass_open && rd_word_pipe[2] == star_word) begin
      assume (returned_star < p_q);
    end
  end

  // properties
  always @(*) begin
    if (rst_n_reg) begin
      // fill: every word of the source slot, in order, before any write
      if (read_grant && pass_open) begin
        assert (sp_req_slot == src_q && {1'b0, sp_req_word} == rd_count && rd_count < ALL_WORDS);
      end
      // a write held through an abort may still be granted
      if (write_grant && !abort) begin
        assert (pass_open && sp_req_slot == dst_q && {1'b0, sp_req_word} == wr_count &&
                ret_count == ALL_WORDS);
      end

      // the drain reads the tracked coefficient exactly once per pass
      if (star_hit) begin
        assert (pass_open && !star_read);
      end
      if (pass_done) begin
        assert (star_read);
      end

      // and every written word holds it where the definition puts it, with its sign
      if (write_grant && pass_open) begin
        assert (star_ok(sp_req_word, sp_req_wdata));
      end

      // done once per pass, the cycle after its last write is granted
      assert (pass_done == (last_grant_q && !abort));
      if (pass_done) begin
        assert (pass_open && wr_count == ALL_WORDS);
      end
    end
  end

  // A pass that negates a nonzero tracked value, in place and with a stalled
  // write, and a pass accepted after an abort.
  function automatic star_negated;
    input [WIDX_W-1:0] word;
    integer lane;
    reg [INDEX_W-1:0] e;
    begin
      star_negated = 1'b0;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        e = source_index({1'b0, word}, lane, h_q);
        if (e[LOGN_MAX-1:0] == star && e[LOGN_MAX] && star_value != 32'd0) begin
          star_negated = 1'b1;
        end
      end
    end
  endfunction

  generate
    if (COVERS != 0) begin : g_covers
      reg negated_seen;
      reg stall_seen;
      reg abort_seen;

      always @(posedge clk) begin
        if (!rst_n_reg) begin
          abort_seen <= 1'b0;
        end else if (abort && pass_open) begin
          abort_seen <= 1'b1;
        end
        if (accept) begin
          negated_seen <= 1'b0;
          stall_seen   <= 1'b0;
        end else begin
          if (write_grant && pass_open && star_negated(sp_req_word)) begin
            negated_seen <= 1'b1;
          end
          if (sp_req_valid && sp_req_write && !sp_req_ready) begin
            stall_seen <= 1'b1;
          end
        end
      end

      always @(*) begin
        if (rst_n_reg) begin
          cover (pass_done);
          cover (pass_done && negated_seen && stall_seen && src_q == dst_q);
          cover (pass_done && abort_seen);
        end
      end
    end
  endgenerate

  generate
    if (HELPERS != 0) begin : g_helpers
      wire filling = u_dut.state_reg == 2'd1;
      wire draining = u_dut.state_reg == 2'd2;
      wire req_read = u_dut.req_valid_reg && !u_dut.req_write_reg;
      wire req_write = u_dut.req_valid_reg && u_dut.req_write_reg;
      wire [COUNT_W-1:0] read_loads = rd_count + {{WIDX_W{1'b0}}, req_read};
      wire [COUNT_W-1:0] write_loads = wr_count + {{WIDX_W{1'b0}}, req_write};
      wire [2:0] out_count = u_dut.u_out.wr_ptr_reg - u_dut.u_out.rd_ptr_reg;
      wire [1:0] pipe_count = {1'b0, rd_valid_pipe[0]} + {1'b0, rd_valid_pipe[1]} +
          {1'b0, rd_valid_pipe[2]};
      wire star_filled = ret_count > {1'b0, star_word};
      reg [INDEX_W-1:0] e;
      integer j;
      integer i;

      always @(*) begin
        if (rst_n_reg) begin
          // control
          assert (u_dut.state_reg != 2'd3);
          assert (pass_open == (u_dut.state_reg != 2'd0 || u_dut.done_reg));
          assert (u_dut.rd_inflight_reg == {1'b0, pipe_count});
          assert (out_count <= 3'd4);
          if (!pass_open && !abort) begin
            assert (!u_dut.req_valid_reg && pipe_count == 2'd0);
          end
          if (!pass_open || filling) begin
            assert (!u_dut.s1_valid_reg && out_count == 3'd0 && !u_dut.drain_active_reg);
          end
          if (!pass_open) begin
            assert (!u_dut.rd_active_reg && !u_dut.setup_active_reg);
          end
          if (pass_open) begin
            assert (h_q[0] && ((g_q * h_q) & MASK) == {{(INDEX_W - 1) {1'b0}}, 1'b1});
            assert (u_dut.h_reg == h_q && u_dut.p_reg == p_q && u_dut.src_slot_reg == src_q &&
                    u_dut.dst_slot_reg == dst_q && u_dut.mask_reg == MASK &&
                    u_dut.step_reg == ((h_q << 3) & MASK) &&
                    u_dut.last_word_reg == WORDS - 1 &&
                    u_dut.sign_bit_reg == {1'b1, {WIDX_W{1'b0}}});
            assert (ret_count + {1'b0, pipe_count} == rd_count);
            assert (rd_count <= ALL_WORDS && wr_count <= ALL_WORDS && issue_count <= ALL_WORDS);
          end
          if (pass_open && req_read) begin
            assert (u_dut.req_slot_reg == src_q && {1'b0, u_dut.req_word_reg} == rd_count);
          end
          if (pass_open && req_write) begin
            assert (u_dut.req_slot_reg == dst_q);
          end
          if (pass_open && filling) begin
            assert (!req_write && read_loads <= ALL_WORDS);
            assert (u_dut.rd_active_reg == (read_loads < ALL_WORDS));
            assert (u_dut.rd_word_reg == read_loads[WIDX_W-1:0]);
            assert (u_dut.fill_word_reg == ret_count[WIDX_W-1:0]);
            assert (u_dut.fill_full_reg == (ret_count == ALL_WORDS));
            assert (issue_count == {COUNT_W{1'b0}} && wr_count == {COUNT_W{1'b0}} && !star_read);
            if (rd_valid_pipe[2]) begin
              assert ({1'b0, rd_word_pipe[2]} == ret_count);
            end
            if (rd_valid_pipe[1]) begin
              assert ({1'b0, rd_word_pipe[1]} == ret_count + {{WIDX_W{1'b0}}, rd_valid_pipe[2]});
            end
            if (rd_valid_pipe[0]) begin
              assert ({1'b0, rd_word_pipe[0]} == ret_count + {{WIDX_W{1'b0}}, rd_valid_pipe[2]} +
                      {{WIDX_W{1'b0}}, rd_valid_pipe[1]});
            end
            if (u_dut.setup_active_reg) begin
              assert (u_dut.setup_index_reg == (({3'b000, u_dut.setup_lane_reg} * h_q) & MASK));
            end
            for (j = 0; j < LANES; j = j + 1) begin
              e = (j * h_q) & MASK;
              if (!u_dut.setup_active_reg || j < u_dut.setup_lane_reg) begin
                assert (u_dut.route_reg[j] == e[2:0] && u_dut.gen_reg[e[2:0]] == e);
              end
            end
          end
          if (pass_open && !filling) begin
            assert (rd_count == ALL_WORDS && ret_count == ALL_WORDS && !req_read);
            assert (!u_dut.setup_active_reg && !u_dut.rd_active_reg);
          end
          if (pass_open && draining) begin
            assert (u_dut.drain_active_reg == (issue_count < ALL_WORDS));
            assert (u_dut.drain_word_reg == issue_count[WIDX_W-1:0]);
            assert (u_dut.out_word_reg == write_loads[WIDX_W-1:0]);
            assert ({2'b00, issue_count} == {2'b00, write_loads} + {{(COUNT_W - 1) {1'b0}}, out_count} +
                    {{(COUNT_W + 1) {1'b0}}, u_dut.s1_valid_reg});
            assert (out_count + {2'b00, u_dut.s1_valid_reg} <= 3'd4);
            if (req_write) begin
              assert (u_dut.req_word_reg == wr_count[WIDX_W-1:0] && wr_count < ALL_WORDS);
            end
            assert (star_read == (issue_count > {1'b0, star_output_word}));
            for (j = 0; j < LANES; j = j + 1) begin
              e = (j * h_q) & MASK;
              assert (u_dut.route_reg[j] == e[2:0]);
              assert (u_dut.gen_reg[e[2:0]] == source_index(issue_count, j, h_q));
            end
          end
          if (pass_open && !filling && !draining) begin
            assert (wr_count == ALL_WORDS && issue_count == ALL_WORDS && star_read);
            assert (!u_dut.req_valid_reg && !u_dut.s1_valid_reg && out_count == 3'd0);
          end

          // the tracked value on its way through the lane RAM, stage 1, the
          // output queue and the request register
          if (pass_open && star_filled) begin
            assert (star_value < p_q);
          end
          if (pass_open && draining && u_dut.s1_valid_reg && star_hit_q) begin
            for (j = 0; j < LANES; j = j + 1) begin
              e = source_index({1'b0, star_output_word}, j, h_q);
              if (e[LOGN_MAX-1:0] == star) begin
                assert (u_dut.route_reg[j] == star_lane);
                assert (u_dut.s1_sign_reg[star_lane] == e[LOGN_MAX]);
              end
            end
          end
          if (pass_open && draining && u_dut.s1_valid_reg) begin
            assert (star_hit_q == (issue_count - 1'b1 == {1'b0, star_output_word}));
          end
          if (pass_open && draining) begin
            for (i = 0; i < 4; i = i + 1) begin
              if (i < out_count) begin
                assert (star_ok(u_dut.out_word_reg + i[WIDX_W-1:0],
                                u_dut.u_out.mem_reg[u_dut.u_out.rd_ptr_reg[1:0]+i[1:0]]));
              end
            end
            if (req_write) begin
              assert (star_ok(u_dut.req_word_reg, u_dut.req_wdata_reg));
            end
          end
        end
      end

      // the tracked value in its lane RAM, and on the RAM output after the
      // drain read that found it
      genvar lane;
      genvar word;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        for (word = 0; word < WORDS; word = word + 1) begin : g_word
          always @(*) begin
            if (rst_n_reg && pass_open && (star_filled || !filling) && star == 8 * word + lane) begin
              assert (u_dut.g_lane[lane].u_ram.mem_reg[word] == star_value);
            end
          end
        end

        always @(*) begin
          if (rst_n_reg && pass_open && draining && u_dut.s1_valid_reg && star_hit_q &&
              star_lane == lane) begin
            assert (u_dut.g_lane[lane].rdata == star_value);
          end
        end
      end
    end
  endgenerate

endmodule
