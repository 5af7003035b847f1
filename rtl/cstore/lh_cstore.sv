// Coefficient store: arbitrated single port, read pipeline, load protocol and set state.
`include "lh_assert.svh"

module lh_cstore
  import lh_pkg::*;
#(
    parameter lh_variant_e Variant = VariantC
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         rd_req_i,
    input  lh_cs_addr_t                  rd_addr_i,
    output logic                         rd_gnt_o,
    output logic                         rd_valid_o,
    output logic          [PayloadW-1:0] rd_data_o,
    output logic                         rd_err_o,
    input  logic                         cls_req_i,
    input  lh_cs_addr_t                  cls_addr_i,
    output logic                         cls_gnt_o,
    output logic                         cls_valid_o,
    output logic          [PayloadW-1:0] cls_data_o,
    output logic                         cls_err_o,
    input  logic                         hold_req_i,
    input  logic          [  SetIdW-1:0] hold_set_i,
    output logic                         hold_done_o,
    output logic                         hold_ok_o,
    input  logic                         release_i,
    input  logic          [  SetIdW-1:0] release_set_i,
    input  logic                         cmd_valid_i,
    input  lh_cs_cmd_t                   cmd_i,
    input  logic                         wr_valid_i,
    output logic                         wr_ready_o,
    input  lh_cs_wr_t                    wr_i,
    output lh_cs_status_t                status_o,
    output logic                         load_done_o,
    output logic                         load_fail_o,
    output logic                         cor_o,
    output logic                         unc_o
);

  localparam int unsigned WrBufDepth = 4;
  localparam int unsigned WrBufCountW = $clog2(WrBufDepth + 1);

  // requesters, highest priority first
  typedef enum logic [2:0] {
    ReqFilter,
    ReqClass,
    ReqWrite,
    ReqCommit,
    ReqScrub
  } req_e;
  localparam int unsigned NumReq = 5;

  typedef enum logic [1:0] {
    ClientFilter,
    ClientClass,
    ClientCommit,
    ClientScrub
  } client_e;

  typedef struct packed {
    logic valid;
    client_e client;
    logic [SetIdW-1:0] set;
  } read_tag_t;

  typedef struct packed {
    logic [SetIdW-1:0]   set;
    logic [SetWordW-1:0] word;
    logic [PayloadW-1:0] payload;
  } wbuf_entry_t;

  // write buffer
  wbuf_entry_t wbuf_in;
  wbuf_entry_t wbuf_out;
  logic wbuf_valid;
  logic wbuf_ready;
  logic wbuf_pop;
  logic [WrBufCountW-1:0] wbuf_count;

  // set state
  logic [SetIdW-1:0] loading_set;
  logic begin_cmd;
  logic commit_cmd;
  logic sets_mismatch;

  // commit
  logic commit_req;
  logic commit_we;
  logic [SetIdW-1:0] commit_set;
  logic [SetWordW-1:0] commit_word;
  logic [PayloadW-1:0] commit_wdata;
  logic commit_busy_d;
  logic commit_done;
  logic commit_ok;
  logic commit_done_q;
  logic commit_ok_q;

  // port
  logic [NumReq-1:0] req;
  logic [NumReq-1:0] gnt;
  logic mem_req;
  logic mem_we;
  logic [SetIdW-1:0] mem_set;
  logic [SetWordW-1:0] mem_word;
  logic [CsAddrW-1:0] mem_addr;
  logic [CsCodeW-1:0] mem_wdata;
  logic [CsCodeW-1:0] mem_rdata;
  read_tag_t tag_issue;

  // read pipeline
  read_tag_t tag_ram_q;
  read_tag_t tag_word_q;
  read_tag_t tag_dec_q;
  logic [CsCodeW-1:0] word_q;
  logic [PayloadW-1:0] dec_payload;
  logic dec_cor;
  logic dec_unc;
  logic [PayloadW-1:0] payload_q;
  logic cor_q;
  logic unc_q;

  // WRITE BUFFER
  assign wbuf_in.set = loading_set;
  assign wbuf_in.word = wr_i.word;
  assign wbuf_in.payload = wr_i.payload;

  lh_fifo #(
      .Width($bits(wbuf_entry_t)),
      .Depth(WrBufDepth)
  ) u_wbuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .in_valid_i(wr_valid_i),
      .in_ready_o(wbuf_ready),
      .in_data_i(wbuf_in),
      .out_valid_o(wbuf_valid),
      .out_ready_i(wbuf_pop),
      .out_data_o(wbuf_out),
      .count_o(wbuf_count)
  );

  assign wr_ready_o = wbuf_ready && rst_ni;

  // SET STATE
  assign begin_cmd  = cmd_valid_i && (cmd_i.op == CsOpBegin);
  assign commit_cmd = cmd_valid_i && (cmd_i.op == CsOpCommit);

  lh_cstore_sets #(
      .Variant(Variant)
  ) u_sets (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .hold_req_i(hold_req_i),
      .hold_set_i(hold_set_i),
      .hold_done_o(hold_done_o),
      .hold_ok_o(hold_ok_o),
      .release_i(release_i),
      .release_set_i(release_set_i),
      .begin_i(begin_cmd),
      .begin_set_i(cmd_i.set),
      .commit_done_i(commit_done),
      .commit_ok_i(commit_ok),
      .commit_busy_d_i(commit_busy_d),
      .degrade_i(unc_q && tag_dec_q.valid),
      .degrade_set_i(tag_dec_q.set),
      .loading_set_o(loading_set),
      .status_o(status_o),
      .mismatch_o(sets_mismatch)
  );

  // COMMIT
  lh_cstore_commit u_commit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(commit_cmd),
      .set_i(cmd_i.set),
      .crc_i(cmd_i.crc),
      .wbuf_empty_i(!wbuf_valid),
      .req_o(commit_req),
      .we_o(commit_we),
      .set_o(commit_set),
      .word_o(commit_word),
      .wdata_o(commit_wdata),
      .gnt_i(gnt[ReqCommit]),
      .rvalid_i(tag_dec_q.valid && tag_dec_q.client == ClientCommit),
      .rdata_i(payload_q),
      .busy_d_o(commit_busy_d),
      .done_o(commit_done),
      .ok_o(commit_ok)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_done_q <= 1'b0;
      commit_ok_q   <= 1'b0;
    end else begin
      commit_done_q <= commit_done;
      commit_ok_q   <= commit_ok;
    end
  end

  assign load_done_o = commit_done_q && commit_ok_q;
  assign load_fail_o = commit_done_q && !commit_ok_q;

  // ARBITER
  // Read requests are masked with the synchronized reset to keep grants low in reset. A
  // registered mask would miss the first cycle after it.
  always_comb begin
    req = '0;
    req[ReqFilter] = rd_req_i && rst_ni;
    req[ReqClass] = cls_req_i && rst_ni;
    req[ReqWrite] = wbuf_valid;
    req[ReqCommit] = commit_req;
    req[ReqScrub] = 1'b0;
  end

  lh_cstore_arb #(
      .NumReq(NumReq)
  ) u_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (req),
      .gnt_o (gnt)
  );

  assign rd_gnt_o  = gnt[ReqFilter];
  assign cls_gnt_o = gnt[ReqClass];
  assign wbuf_pop  = gnt[ReqWrite];

  // PORT MUX
  always_comb begin
    mem_we = 1'b0;
    mem_set = rd_addr_i.set;
    mem_word = rd_addr_i.word;
    mem_wdata = CsCodeW'(commit_wdata);
    tag_issue = '0;
    tag_issue.valid = 1'b1;
    tag_issue.client = ClientFilter;
    if (gnt[ReqClass]) begin
      mem_set = cls_addr_i.set;
      mem_word = cls_addr_i.word;
      tag_issue.client = ClientClass;
    end else if (gnt[ReqWrite]) begin
      mem_we = 1'b1;
      mem_set = wbuf_out.set;
      mem_word = wbuf_out.word;
      mem_wdata = CsCodeW'(wbuf_out.payload);
      tag_issue.valid = 1'b0;
    end else if (gnt[ReqCommit]) begin
      mem_we = commit_we;
      mem_set = commit_set;
      mem_word = commit_word;
      tag_issue.client = ClientCommit;
      tag_issue.valid = !commit_we;
    end
    tag_issue.set = mem_set;
    if (!mem_req) begin
      tag_issue.valid = 1'b0;
    end
  end

  assign mem_req  = (gnt != '0);
  assign mem_addr = cs_base(mem_set) + CsAddrW'(mem_word);

  lh_cstore_mem u_mem (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (mem_req),
      .we_i   (mem_we),
      .addr_i (mem_addr),
      .wdata_i(mem_wdata),
      .rdata_o(mem_rdata)
  );

  // READ PIPELINE
  // Check bits are not generated yet, and the decode stage passes the payload through.
  assign dec_payload = word_q[PayloadW-1:0];
  assign dec_cor = 1'b0;
  assign dec_unc = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_ram_q <= '0;
      tag_word_q <= '0;
      tag_dec_q <= '0;
      cor_q <= 1'b0;
      unc_q <= 1'b0;
    end else begin
      tag_ram_q <= tag_issue;
      tag_word_q <= tag_ram_q;
      tag_dec_q <= tag_word_q;
      cor_q <= tag_word_q.valid && dec_cor;
      unc_q <= tag_word_q.valid && dec_unc;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_ram_q.valid) begin
      word_q <= mem_rdata;
    end
    if (tag_word_q.valid) begin
      payload_q <= dec_payload;
    end
  end

  // RESPONSES
  assign rd_valid_o = tag_dec_q.valid && (tag_dec_q.client == ClientFilter);
  assign rd_data_o = payload_q;
  assign rd_err_o = rd_valid_o && unc_q;
  assign cls_valid_o = tag_dec_q.valid && (tag_dec_q.client == ClientClass);
  assign cls_data_o = payload_q;
  assign cls_err_o = cls_valid_o && unc_q;
  assign cor_o = cor_q;
  assign unc_o = unc_q;

  // Check bits are not read until the decoder is built, and the set state mismatch has no
  // counter port at the top.
  logic unused_signals;
  assign unused_signals = sets_mismatch ^ ^wbuf_count ^ ^word_q[CsCodeW-1:PayloadW];

  // ASSERTIONS
  `LH_ASSERT(ReqAddrStable, (rd_req_i && !rd_gnt_o) |=> (rd_req_i && $stable(rd_addr_i)), clk_i,
             rst_ni)
  `LH_ASSERT(ClsAddrStable, (cls_req_i && !cls_gnt_o) |=> (cls_req_i && $stable(cls_addr_i)),
             clk_i, rst_ni)
  `LH_ASSERT(
      WriteWhileLoading,
      wr_valid_i |-> (status_o.loading_any && !status_o.begin_pending && !status_o.commit_busy),
      clk_i, rst_ni)
  `LH_ASSERT(WriteBelowCrcWord, wr_valid_i |-> (wr_i.word < set_crc_word(loading_set)), clk_i,
             rst_ni)
  `LH_ASSERT_HANDSHAKE(WriteHandshake, wr_valid_i, wr_ready_o, wr_i, clk_i, rst_ni)
  `LH_ASSERT(
      CommitWhileLoading,
      commit_cmd |-> (status_o.loading_any && !status_o.begin_pending && !status_o.commit_busy),
      clk_i, rst_ni)
  `LH_ASSERT(CommitOfLoadingSet, commit_cmd |-> (cmd_i.set == loading_set), clk_i, rst_ni)
  `LH_ASSERT(BeginNotDuringCommit, begin_cmd |-> !status_o.commit_busy, clk_i, rst_ni)
  `LH_ASSERT(ReadDataLatency, rd_gnt_o |-> ##CsRdLatency rd_valid_o, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(GrantKnown, gnt, clk_i, rst_ni)

endmodule
