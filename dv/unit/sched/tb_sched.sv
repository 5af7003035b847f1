// Unit testbench of lh_sched in both variants, each with its own stimulus and log.
`timescale 1ns / 1ps

module tb_sched;
  import lh_pkg::*;

  logic done_c;
  logic done_r;
  int   errors_c;
  int   errors_r;

  sched_bench #(
      .Variant(VariantC),
      .Tag("c")
  ) u_bench_c (
      .done_o  (done_c),
      .errors_o(errors_c)
  );

  sched_bench #(
      .Variant(VariantR),
      .Tag("r")
  ) u_bench_r (
      .done_o  (done_r),
      .errors_o(errors_r)
  );

  initial begin
    wait (done_c === 1'b1 && done_r === 1'b1);
    if (errors_c + errors_r != 0) begin
      $display("tb_sched: %0d testbench errors", errors_c + errors_r);
      $fatal(1);
    end
    $display("tb_sched: both variants finished");
    $finish;
  end

endmodule
