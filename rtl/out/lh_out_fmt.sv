// Record formatter: one descriptor becomes an event or overflow record with its CRC-32.
`include "lh_assert.svh"

module lh_out_fmt
  import lh_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 rec_valid_i,
    output logic                 rec_ready_o,
    input  lh_rec_hdr_t          rec_hdr_i,
    input  lh_ch_result_t        rec_ch_i       [NumCh],
    output logic                 word_valid_o,
    input  logic                 word_ready_i,
    output logic          [31:0] word_data_o,
    output logic                 word_last_o,
    output logic                 word_overflow_o,
    output logic                 idle_o
);

  localparam int unsigned WordIdxW = $clog2(RecEventWords);
  localparam int unsigned LenW = 16;

  typedef enum logic [1:0] {
    FmtIdle,
    FmtBody,
    FmtCrc
  } fmt_state_e;

  fmt_state_e state_q;
  logic [WordIdxW-1:0] word_q;
  logic [31:0] crc_q;
  logic [31:0] crc_next;
  lh_rec_hdr_t hdr_q;
  lh_ch_result_t ch_q[NumCh];

  logic is_overflow;
  logic [WordIdxW-1:0] last_body;
  logic [WordIdxW-1:0] ch_word;
  logic [ChW-1:0] ch_index;
  lh_ch_result_t ch_sel;
  logic [31:0] body_word;
  logic start;
  logic push;

  assign is_overflow = (hdr_q.rtype == RecOverflow);
  assign last_body = is_overflow ? WordIdxW'(RecOverflowWords - 2) : WordIdxW'(RecEventWords - 2);

  // CHANNEL SELECT
  assign ch_word = word_q - WordIdxW'(RecHdrWords);
  assign ch_index = ch_word[WordIdxW-1:2];
  assign ch_sel = ch_q[ch_index];

  // BODY WORD
  always_comb begin
    body_word = '0;
    case (word_q)
      WordIdxW'(0): begin
        body_word[31:28] = hdr_q.rtype;
        body_word[23:16] = hdr_q.flags;
        if (is_overflow) begin
          body_word[LenW-1:0] = LenW'(RecOverflowWords);
        end else begin
          body_word[27:24] = hdr_q.cls;
          body_word[LenW-1:0] = LenW'(RecEventWords);
        end
      end
      WordIdxW'(1): body_word = hdr_q.seq;
      WordIdxW'(2): body_word = hdr_q.ts[31:0];
      WordIdxW'(3): begin
        body_word[15:0] = hdr_q.ts[TsW-1:32];
        if (!is_overflow) begin
          body_word[27:16] = hdr_q.fired;
        end
      end
      WordIdxW'(4): body_word = hdr_q.t;
      default: begin
        if (is_overflow) begin
          body_word = hdr_q.run_index;
        end else begin
          case (ch_word[1:0])
            2'd0: body_word = ch_sel.amp;
            2'd1: body_word = ch_sel.chi2;
            2'd2: body_word = {ch_sel.delay, 16'(ch_sel.baseline)};
            default: body_word[7:0] = ch_sel.flags;
          endcase
        end
      end
    endcase
  end

  lh_crc32 #(
      .DataW(32)
  ) u_crc (
      .crc_i (crc_q),
      .data_i(body_word),
      .crc_o (crc_next)
  );

  // HANDSHAKES
  assign word_valid_o = (state_q != FmtIdle);
  assign word_data_o = (state_q == FmtCrc) ? ~crc_q : body_word;
  assign word_last_o = (state_q == FmtCrc);
  assign word_overflow_o = is_overflow;
  assign push = word_valid_o && word_ready_i;
  assign rec_ready_o = rst_ni && ((state_q == FmtIdle) || (state_q == FmtCrc && word_ready_i));
  assign start = rec_valid_i && rec_ready_o;
  assign idle_o = (state_q == FmtIdle);

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FmtIdle;
      word_q  <= '0;
      crc_q   <= '1;
    end else if (start) begin
      state_q <= FmtBody;
      word_q  <= '0;
      crc_q   <= '1;
    end else if (push) begin
      if (state_q == FmtCrc) begin
        state_q <= FmtIdle;
      end else begin
        crc_q  <= crc_next;
        word_q <= word_q + 1'b1;
        if (word_q == last_body) begin
          state_q <= FmtCrc;
        end
      end
    end
  end

  // DESCRIPTOR
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_q <= '0;
    end else if (start) begin
      hdr_q <= rec_hdr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      ch_q <= rec_ch_i;
    end
  end

  // ASSERTIONS
  `LH_ASSERT(RecTypeLegal, start |-> (rec_hdr_i.rtype inside {RecEvent, RecOverflow}), clk_i,
             rst_ni)
  `LH_ASSERT(RecHdrStable, (rec_valid_i && !rec_ready_o) |=> (rec_valid_i && $stable(rec_hdr_i)),
             clk_i, rst_ni)
  `LH_ASSERT_HANDSHAKE(WordHandshake, word_valid_o, word_ready_i, {word_data_o, word_last_o},
                       clk_i, rst_ni)
  `LH_ASSERT(WordIndexRange, word_q <= WordIdxW'(RecEventWords - 1), clk_i, rst_ni)

endmodule
