// Logs when the raw words that bound each channel's readout leave the output.
module lh_raw_marks
  import lh_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] cycle_i,
    input logic [31:0] tdata_i,
    input logic        tvalid_i,
    input logic        tready_i,
    input logic        tlast_i
);

  localparam int unsigned FirstRawWord = RecEventWords - 1;

  string case_dir;
  int marks_fd;
  int unsigned record_index;
  int unsigned word_index;
  int unsigned record_len;

  initial begin
    record_index = 0;
    word_index = 0;
    record_len = 0;
    marks_fd = 0;
    if ($value$plusargs("case=%s", case_dir)) marks_fd = $fopen({case_dir, "/raw_marks.txt"}, "w");
    if (marks_fd == 0) $fatal(1, "TB_ERROR cannot write %s/raw_marks.txt", case_dir);
  end

  final $fclose(marks_fd);

  // ACCEPTED WORDS
  // Words 974 and 1022 of every channel, with the number of the record in records.txt.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_index <= 0;
    end else if (tvalid_i && tready_i) begin
      if (word_index == 0) record_len <= tdata_i[15:0];
      if (record_len == RecRawWords && word_index >= FirstRawWord &&
          word_index < FirstRawWord + NumCh * RawWordsPerCh &&
          ((word_index - FirstRawWord) % RawWordsPerCh == 974 ||
           (word_index - FirstRawWord) % RawWordsPerCh == 1022))
        $fdisplay(marks_fd, "%0d %0d %0d", record_index, word_index, cycle_i);
      if (tlast_i) begin
        record_index <= record_index + 1;
        word_index   <= 0;
      end else begin
        word_index <= word_index + 1;
      end
    end
  end

endmodule
