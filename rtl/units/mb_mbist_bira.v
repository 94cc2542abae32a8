// Redundancy analyzer of one March lane with six sub-analyzers for two spare rows and two spare columns.
`include "mb_widths.vh"
module mb_mbist_bira #(
    parameter integer AW = 12,
    parameter integer DW = 64,
    parameter integer CW = 3
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      clr_i,
    input  wire                      en_i,
    input  wire [               3:0] avail_i,
    input  wire                      evt_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the row field of the address matters to the analysis.
    input  wire [            AW-1:0] evt_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            DW-1:0] evt_bits_i,
    input  wire                      end_i,
    output reg                       res_valid_o,
    output reg  [               1:0] res_state_o,
    output reg  [`MB_REP_WORD_W-1:0] res_word_o,
    output reg  [               2:0] res_count_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NSUB = 6;
  localparam integer ROW_W = AW - CW;
  localparam integer BIT_W = MB_REP_BIT_W;
  localparam integer CNT_W = 3;

  // Bit p of an order is set where position p takes a column.
  localparam [4*NSUB-1:0] ORDERS = {4'b0011, 4'b0101, 4'b1001, 4'b0110, 4'b1010, 4'b1100};

  // The merge tree has a power-of-two width.
  localparam integer TREE_N = 1 << $clog2(DW);

  integer                    i;
  integer                    w;
  integer                    k;
  integer                    e;
  integer                    p;

  // INPUT STAGE
  // Everything that does not depend on the sub-analyzers is worked out here, so the
  // allocation loop of the next stage only compares against stored rows and columns.
  // The lowest two failing bits and their count come from a tree that merges pairs of
  // neighbouring groups. Each node holds the count of its group, saturated at three,
  // with the index of its lowest two failing bits.
  reg     [    2*TREE_N-1:0] in_tree_cnt;
  reg     [BIT_W*TREE_N-1:0] in_tree_lo;
  reg     [BIT_W*TREE_N-1:0] in_tree_lo2;
  reg     [             1:0] in_low_cnt;
  reg     [             1:0] in_high_cnt;
  reg     [             2:0] in_sum;

  reg                        in_valid_q;
  reg     [       ROW_W-1:0] in_row_q;
  reg     [       BIT_W-1:0] in_lo_q;  // lowest failing bit
  reg     [       BIT_W-1:0] in_lo2_q;  // second lowest failing bit
  reg     [             1:0] in_cnt_q;  // failing bits, 3 for three or more
  reg                        in_end_q;
  reg                        in_clr_q;
  reg     [             3:0] in_avail_q;

  always @(*) begin
    in_tree_cnt = {(2 * TREE_N) {1'b0}};
    for (i = 0; i < TREE_N; i = i + 1) begin
      in_tree_lo[BIT_W*i+:BIT_W]  = i[BIT_W-1:0];
      in_tree_lo2[BIT_W*i+:BIT_W] = i[BIT_W-1:0];
    end
    for (i = 0; i < DW; i = i + 1) begin
      in_tree_cnt[2*i] = evt_bits_i[i];
    end

    for (w = 1; w < TREE_N; w = 2 * w) begin
      for (i = 0; i < TREE_N; i = i + 2 * w) begin
        in_low_cnt  = in_tree_cnt[2*i+:2];
        in_high_cnt = in_tree_cnt[2*(i+w)+:2];
        if (in_low_cnt == 2'd0) begin
          in_tree_lo[BIT_W*i+:BIT_W]  = in_tree_lo[BIT_W*(i+w)+:BIT_W];
          in_tree_lo2[BIT_W*i+:BIT_W] = in_tree_lo2[BIT_W*(i+w)+:BIT_W];
        end else if (in_low_cnt == 2'd1) begin
          in_tree_lo2[BIT_W*i+:BIT_W] = in_tree_lo[BIT_W*(i+w)+:BIT_W];
        end
        in_sum = {1'b0, in_low_cnt} + {1'b0, in_high_cnt};
        in_tree_cnt[2*i+:2] = (in_sum > 3'd3) ? 2'd3 : in_sum[1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_row_q   <= {ROW_W{1'b0}};
      in_lo_q    <= {BIT_W{1'b0}};
      in_lo2_q   <= {BIT_W{1'b0}};
      in_cnt_q   <= 2'd0;
      in_end_q   <= 1'b0;
      in_clr_q   <= 1'b0;
      in_avail_q <= 4'd0;
    end else begin
      in_valid_q <= evt_valid_i && en_i && !clr_i;
      in_row_q   <= evt_addr_i[AW-1:CW];
      in_lo_q    <= in_tree_lo[BIT_W-1:0];
      in_lo2_q   <= in_tree_lo2[BIT_W-1:0];
      in_cnt_q   <= in_tree_cnt[1:0];
      in_end_q   <= end_i && !clr_i;
      in_clr_q   <= clr_i;
      in_avail_q <= avail_i;
    end
  end

  // ORDERS WITH THE AVAILABLE SLOTS
  // Positions beyond the available spares of a kind are dropped. A sub-analyzer that
  // needs a spare past the end of its shortened order dies.
  reg [      1:0] av_rows;
  reg [      1:0] av_cols;
  reg [      1:0] av_taken_rows;
  reg [      1:0] av_taken_cols;
  reg [CNT_W-1:0] av_len        [0:NSUB-1];
  reg [      3:0] av_seq        [0:NSUB-1];  // bit set where the position takes a column

  always @(*) begin
    av_rows = {1'b0, in_avail_q[0]} + {1'b0, in_avail_q[1]};
    av_cols = {1'b0, in_avail_q[2]} + {1'b0, in_avail_q[3]};
    for (k = 0; k < NSUB; k = k + 1) begin
      av_len[k]     = {CNT_W{1'b0}};
      av_seq[k]     = 4'd0;
      av_taken_rows = 2'd0;
      av_taken_cols = 2'd0;
      for (p = 0; p < 4; p = p + 1) begin
        if (ORDERS[4*k+p]) begin
          if (av_taken_cols < av_cols) begin
            av_seq[k][av_len[k][1:0]] = 1'b1;
            av_len[k]                 = av_len[k] + 1'b1;
            av_taken_cols             = av_taken_cols + 1'b1;
          end
        end else if (av_taken_rows < av_rows) begin
          av_len[k]     = av_len[k] + 1'b1;
          av_taken_rows = av_taken_rows + 1'b1;
        end
      end
    end
  end

  // SUB-ANALYZERS
  // After an end the registers keep the memory's final state for one more cycle, for
  // the result, and stale_q makes the loop see them as empty in that cycle. Emptying
  // clears only the enables, counts and dead flags, and the result masks a row or
  // column of a slot not in use. Each sub-analyzer is worked out twice, from its
  // registers and from empty, and stale_q picks one at the end, so its wide fan-out
  // stays off the compare and allocation logic.
  reg [NSUB*2*ROW_W-1:0] sa_row_q;
  reg [NSUB*2-1:0] sa_row_en_q;
  reg [NSUB*2*BIT_W-1:0] sa_col_q;
  reg [NSUB*2-1:0] sa_col_en_q;
  reg [NSUB*CNT_W-1:0] sa_cnt_q;
  reg [NSUB-1:0] sa_dead_q;
  reg sa_seen_q;
  reg sa_stale_q;

  reg [NSUB*2*ROW_W-1:0] sa_row_d;
  reg [NSUB*2-1:0] sa_row_en_d;
  reg [NSUB*2*BIT_W-1:0] sa_col_d;
  reg [NSUB*2-1:0] sa_col_en_d;
  reg [NSUB*CNT_W-1:0] sa_cnt_d;
  reg [NSUB-1:0] sa_dead_d;
  reg sa_seen_d;

  reg [ROW_W-1:0] cur_row[0:1];
  reg [BIT_W-1:0] cur_col[0:1];
  reg [1:0] cur_row_en;
  reg [1:0] cur_col_en;
  reg [CNT_W-1:0] cur_cnt;
  reg cur_dead;
  reg cur_done;
  reg cur_lo_cov;
  reg cur_lo2_cov;
  reg cur_row_slot;
  reg cur_col_slot;
  reg [CNT_W-1:0] pos_cnt;
  reg [2:0] pos_ok;  // position p after the count exists
  reg [2:0] pos_col;  // and takes a column
  reg row_free;
  reg col0_free;
  reg col1_free;
  reg one_col;  // one more column covers the word
  reg two_col;  // two more columns cover it
  reg [1:0] take_row;
  reg [1:0] take_cols;
  reg [ROW_W-1:0] nxt_row[0:3];  // slot s from the registers at s, from empty at 2 + s
  reg [BIT_W-1:0] nxt_col[0:3];
  reg [3:0] nxt_row_en;
  reg [3:0] nxt_col_en;
  reg [CNT_W-1:0] nxt_cnt[0:1];
  reg [1:0] nxt_dead;

  always @(*) begin
    sa_seen_d = (sa_seen_q && !sa_stale_q) || in_valid_q;

    for (k = 0; k < NSUB; k = k + 1) begin
      for (e = 0; e < 2; e = e + 1) begin
        cur_row[0] = sa_row_q[(2*k)*ROW_W+:ROW_W];
        cur_row[1] = sa_row_q[(2*k+1)*ROW_W+:ROW_W];
        cur_col[0] = sa_col_q[(2*k)*BIT_W+:BIT_W];
        cur_col[1] = sa_col_q[(2*k+1)*BIT_W+:BIT_W];
        cur_row_en = (e == 0) ? sa_row_en_q[2*k+:2] : 2'b00;
        cur_col_en = (e == 0) ? sa_col_en_q[2*k+:2] : 2'b00;
        cur_cnt = (e == 0) ? sa_cnt_q[k*CNT_W+:CNT_W] : {CNT_W{1'b0}};
        cur_dead = (e == 0) && sa_dead_q[k];

        // Covered words
        cur_lo_cov  = (cur_col_en[0] && cur_col[0] == in_lo_q) || (cur_col_en[1] && cur_col[1] == in_lo_q);
        cur_lo2_cov = (cur_col_en[0] && cur_col[0] == in_lo2_q) ||
          (cur_col_en[1] && cur_col[1] == in_lo2_q);
        cur_done = (cur_row_en[0] && cur_row[0] == in_row_q) ||
          (cur_row_en[1] && cur_row[1] == in_row_q) || (in_cnt_q == 2'd1 && cur_lo_cov) ||
          (in_cnt_q == 2'd2 && cur_lo_cov && cur_lo2_cov) || !in_valid_q;

        // Allocation
        // A word takes at most two columns and then a row, so the steps are unrolled:
        // the positions of the order at the count and the two after it are looked up
        // first, and each step only tests whether the one before it went on. A slot in
        // use is never written again, so slots that change in the middle of a memory
        // kill a sub-analyzer instead of moving one of its spares.
        for (p = 0; p < 3; p = p + 1) begin
          pos_cnt    = cur_cnt + p[CNT_W-1:0];
          pos_ok[p]  = pos_cnt < av_len[k];
          pos_col[p] = av_seq[k][pos_cnt[1:0]];
        end
        cur_row_slot = !in_avail_q[0] || cur_row_en[0];
        cur_col_slot = !in_avail_q[2] || cur_col_en[0];
        row_free     = !cur_row_en[cur_row_slot];
        col0_free    = !cur_col_en[cur_col_slot];
        col1_free    = !cur_col_en[1] && !cur_col_slot;
        one_col      = (in_cnt_q == 2'd1) || (in_cnt_q == 2'd2 && (cur_lo_cov || cur_lo2_cov));
        two_col      = (in_cnt_q == 2'd1) || (in_cnt_q == 2'd2);

        // step that takes a row, or 3 for none
        take_row     = 2'd3;
        take_cols    = 2'd0;
        if (!cur_done && !cur_dead) begin
          if (!pos_ok[0]) begin
            cur_dead = 1'b1;
          end else if (!pos_col[0]) begin
            take_row = 2'd0;
          end else if (!col0_free) begin
            cur_dead = 1'b1;
          end else if (one_col) begin
            take_cols = 2'd1;
          end else if (!pos_ok[1]) begin
            take_cols = 2'd1;
            cur_dead  = 1'b1;
          end else if (!pos_col[1]) begin
            take_cols = 2'd1;
            take_row  = 2'd1;
          end else if (!col1_free) begin
            take_cols = 2'd1;
            cur_dead  = 1'b1;
          end else if (two_col) begin
            take_cols = 2'd2;
          end else if (pos_ok[2] && !pos_col[2]) begin
            take_cols = 2'd2;
            take_row  = 2'd2;
          end else begin
            take_cols = 2'd2;
            cur_dead  = 1'b1;
          end
        end

        if (take_row != 2'd3 && !row_free) begin
          cur_dead = 1'b1;
        end else if (take_row != 2'd3) begin
          cur_row[cur_row_slot]    = in_row_q;
          cur_row_en[cur_row_slot] = 1'b1;
        end
        if (take_cols != 2'd0) begin
          cur_col[cur_col_slot]    = cur_lo_cov ? in_lo2_q : in_lo_q;
          cur_col_en[cur_col_slot] = 1'b1;
        end
        if (take_cols == 2'd2) begin
          cur_col[1]    = in_lo2_q;
          cur_col_en[1] = 1'b1;
        end
        cur_cnt            = cur_cnt + {1'b0, take_cols} + {2'b00, take_row != 2'd3 && row_free};

        nxt_row[2*e]       = cur_row[0];
        nxt_row[2*e+1]     = cur_row[1];
        nxt_col[2*e]       = cur_col[0];
        nxt_col[2*e+1]     = cur_col[1];
        nxt_row_en[2*e+:2] = cur_row_en;
        nxt_col_en[2*e+:2] = cur_col_en;
        nxt_cnt[e]         = cur_cnt;
        nxt_dead[e]        = cur_dead;
      end

      sa_row_d[(2*k)*ROW_W+:ROW_W]   = sa_stale_q ? nxt_row[2] : nxt_row[0];
      sa_row_d[(2*k+1)*ROW_W+:ROW_W] = sa_stale_q ? nxt_row[3] : nxt_row[1];
      sa_col_d[(2*k)*BIT_W+:BIT_W]   = sa_stale_q ? nxt_col[2] : nxt_col[0];
      sa_col_d[(2*k+1)*BIT_W+:BIT_W] = sa_stale_q ? nxt_col[3] : nxt_col[1];
      sa_row_en_d[2*k+:2]            = sa_stale_q ? nxt_row_en[3:2] : nxt_row_en[1:0];
      sa_col_en_d[2*k+:2]            = sa_stale_q ? nxt_col_en[3:2] : nxt_col_en[1:0];
      sa_cnt_d[k*CNT_W+:CNT_W]       = sa_stale_q ? nxt_cnt[1] : nxt_cnt[0];
      sa_dead_d[k]                   = sa_stale_q ? nxt_dead[1] : nxt_dead[0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_row_q <= {(NSUB * 2 * ROW_W) {1'b0}};
      sa_col_q <= {(NSUB * 2 * BIT_W) {1'b0}};
    end else begin
      sa_row_q <= sa_row_d;
      sa_col_q <= sa_col_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_row_en_q <= {(NSUB * 2) {1'b0}};
      sa_col_en_q <= {(NSUB * 2) {1'b0}};
      sa_cnt_q    <= {(NSUB * CNT_W) {1'b0}};
      sa_dead_q   <= {NSUB{1'b0}};
      sa_seen_q   <= 1'b0;
      sa_stale_q  <= 1'b0;
    end else if (in_clr_q) begin
      sa_row_en_q <= {(NSUB * 2) {1'b0}};
      sa_col_en_q <= {(NSUB * 2) {1'b0}};
      sa_cnt_q    <= {(NSUB * CNT_W) {1'b0}};
      sa_dead_q   <= {NSUB{1'b0}};
      sa_seen_q   <= 1'b0;
      sa_stale_q  <= 1'b0;
    end else begin
      sa_row_en_q <= sa_row_en_d;
      sa_col_en_q <= sa_col_en_d;
      sa_cnt_q    <= sa_cnt_d;
      sa_dead_q   <= sa_dead_d;
      sa_seen_q   <= sa_seen_d;
      sa_stale_q  <= in_end_q;
    end
  end

  // RESULT
  // The live sub-analyzer with the fewest spares wins, the lowest order on a tie. Every
  // pair is compared at once and the winner is one-hot, so the choice is a few levels
  // deep instead of a chain through six compares.
  reg     [          NSUB-1:0] res_win;
  reg                          res_live;
  reg     [         CNT_W-1:0] res_best_cnt;
  reg     [`MB_REP_WORD_W-1:0] res_word_d;
  integer                      j;

  always @(*) begin
    res_live = ~&sa_dead_q;
    for (k = 0; k < NSUB; k = k + 1) begin
      res_win[k] = !sa_dead_q[k];
      for (j = 0; j < NSUB; j = j + 1) begin
        if (j < k && !sa_dead_q[j] && sa_cnt_q[j*CNT_W+:CNT_W] <= sa_cnt_q[k*CNT_W+:CNT_W]) begin
          res_win[k] = 1'b0;
        end
        if (j > k && !sa_dead_q[j] && sa_cnt_q[j*CNT_W+:CNT_W] < sa_cnt_q[k*CNT_W+:CNT_W]) begin
          res_win[k] = 1'b0;
        end
      end
    end

    res_best_cnt = {CNT_W{1'b0}};
    res_word_d   = {`MB_REP_WORD_W{1'b0}};
    for (k = 0; k < NSUB; k = k + 1) begin
      if (res_win[k]) begin
        res_best_cnt = res_best_cnt | sa_cnt_q[k*CNT_W+:CNT_W];
        res_word_d[MB_REP_ROW0+:ROW_W] = res_word_d[MB_REP_ROW0+:ROW_W] |
            (sa_row_q[(2*k)*ROW_W+:ROW_W] & {ROW_W{sa_row_en_q[2*k]}});
        res_word_d[MB_REP_ROW0+MB_REP_ROW_W] = res_word_d[MB_REP_ROW0+MB_REP_ROW_W] | sa_row_en_q[2*k];
        res_word_d[MB_REP_ROW1+:ROW_W] = res_word_d[MB_REP_ROW1+:ROW_W] |
            (sa_row_q[(2*k+1)*ROW_W+:ROW_W] & {ROW_W{sa_row_en_q[2*k+1]}});
        res_word_d[MB_REP_ROW1+MB_REP_ROW_W] = res_word_d[MB_REP_ROW1+MB_REP_ROW_W] |
            sa_row_en_q[2*k+1];
        res_word_d[MB_REP_COL0+:BIT_W] = res_word_d[MB_REP_COL0+:BIT_W] |
            (sa_col_q[(2*k)*BIT_W+:BIT_W] & {BIT_W{sa_col_en_q[2*k]}});
        res_word_d[MB_REP_COL0+BIT_W] = res_word_d[MB_REP_COL0+BIT_W] | sa_col_en_q[2*k];
        res_word_d[MB_REP_COL1+:BIT_W] = res_word_d[MB_REP_COL1+:BIT_W] |
            (sa_col_q[(2*k+1)*BIT_W+:BIT_W] & {BIT_W{sa_col_en_q[2*k+1]}});
        res_word_d[MB_REP_COL1+BIT_W] = res_word_d[MB_REP_COL1+BIT_W] | sa_col_en_q[2*k+1];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_o <= 1'b0;
      res_state_o <= MB_REP_NONE;
      res_word_o  <= {`MB_REP_WORD_W{1'b0}};
      res_count_o <= 3'd0;
    end else begin
      res_valid_o <= sa_stale_q;
      if (sa_stale_q) begin
        if (!sa_seen_q) begin
          res_state_o <= MB_REP_NONE;
          res_word_o  <= {`MB_REP_WORD_W{1'b0}};
          res_count_o <= 3'd0;
        end else if (!res_live) begin
          res_state_o <= MB_REP_UNREP;
          res_word_o  <= {`MB_REP_WORD_W{1'b0}};
          res_count_o <= 3'd0;
        end else begin
          res_state_o <= MB_REP_REPAIRED;
          res_word_o  <= res_word_d;
          res_count_o <= res_best_cnt;
        end
      end
    end
  end

endmodule
