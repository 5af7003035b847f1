// Commit of a loaded set: CRC word write, read-back through the decoder and CRC compare.
`include "lh_assert.svh"

module lh_cstore_commit
  import lh_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                start_i,
    input  logic [  SetIdW-1:0] set_i,
    input  logic [        31:0] crc_i,
    input  logic                wbuf_empty_i,
    output logic                req_o,
    output logic                we_o,
    output logic [  SetIdW-1:0] set_o,
    output logic [SetWordW-1:0] word_o,
    output logic [PayloadW-1:0] wdata_o,
    input  logic                gnt_i,
    input  logic                rvalid_i,
    input  logic [PayloadW-1:0] rdata_i,
    input  logic                runc_i,
    output logic                busy_d_o,
    output logic                done_o,
    output logic                ok_o
);

  typedef enum logic [2:0] {
    CommitIdle,
    CommitDrain,
    CommitWriteCrc,
    CommitRead,
    CommitWait,
    CommitCheck
  } commit_state_e;

  commit_state_e state_q;
  commit_state_e state_d;
  logic [SetIdW-1:0] set_q;
  logic [31:0] expected_q;
  logic [SetWordW-1:0] issue_q;
  logic [SetWordW-1:0] resp_q;
  logic [SetWordW-1:0] crc_word;
  logic [SetWordW-1:0] last_word;
  logic [31:0] crc_q;
  logic [31:0] crc_next;
  logic unc_seen_q;

  assign crc_word  = set_crc_word(set_q);
  assign last_word = crc_word - 1'b1;

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    case (state_q)
      CommitIdle: if (start_i) state_d = CommitDrain;
      CommitDrain: if (wbuf_empty_i) state_d = CommitWriteCrc;
      CommitWriteCrc: if (gnt_i) state_d = CommitRead;
      CommitRead: if (gnt_i && issue_q == last_word) state_d = CommitWait;
      CommitWait: if (rvalid_i && resp_q == last_word) state_d = CommitCheck;
      default: state_d = CommitIdle;
    endcase
  end

  // REQUESTS
  assign req_o = (state_q == CommitWriteCrc) || (state_q == CommitRead);
  assign we_o = (state_q == CommitWriteCrc);
  assign set_o = set_q;
  assign word_o = (state_q == CommitWriteCrc) ? crc_word : issue_q;
  assign wdata_o = PayloadW'(expected_q);

  // CRC OF THE READ-BACK
  lh_crc32 #(
      .DataW(CsCodeW)
  ) u_crc (
      .crc_i (crc_q),
      .data_i(CsCodeW'(rdata_i)),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CommitIdle;
      set_q <= '0;
      expected_q <= '0;
      issue_q <= '0;
      resp_q <= '0;
      crc_q <= '1;
      unc_seen_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == CommitIdle && start_i) begin
        set_q <= set_i;
        expected_q <= crc_i;
        issue_q <= '0;
        resp_q <= '0;
        crc_q <= '1;
        unc_seen_q <= 1'b0;
      end
      if (state_q == CommitRead && gnt_i) begin
        issue_q <= issue_q + 1'b1;
      end
      if (rvalid_i) begin
        resp_q <= resp_q + 1'b1;
        crc_q <= crc_next;
        unc_seen_q <= unc_seen_q || runc_i;
      end
    end
  end

  // OUTCOME
  assign busy_d_o = (state_d != CommitIdle);
  assign done_o = (state_q == CommitCheck);
  assign ok_o = (~crc_q == expected_q) && !unc_seen_q;

  // ASSERTIONS
  `LH_ASSERT(StartWhenIdle, start_i |-> (state_q == CommitIdle), clk_i, rst_ni)
  `LH_ASSERT(ReadBackInOrder, rvalid_i |-> (state_q inside {CommitRead, CommitWait}), clk_i, rst_ni)
  `LH_ASSERT(ReadBackCount, rvalid_i |-> (resp_q <= last_word), clk_i, rst_ni)

endmodule
