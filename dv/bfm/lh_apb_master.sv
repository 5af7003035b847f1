module lh_apb_master
  import lh_pkg::*;
(
    input  logic                clk_i,
    input  logic [        63:0] cycle_i,
    output logic [ApbAddrW-1:0] paddr_o,
    output logic                psel_o,
    output logic                penable_o,
    output logic                pwrite_o,
    output logic [        31:0] pwdata_o,
    output logic [         3:0] pstrb_o,
    output logic [         2:0] pprot_o,
    input  logic [        31:0] prdata_i,
    input  logic                pready_i,
    input  logic                pslverr_i,
    input  logic                irq_i,
    output logic                done_o,
    output logic [        63:0] completed_o
);

  typedef enum int {
    OpWrite = 0,
    OpRead = 1,
    OpReadRecord = 2,
    OpWriteError = 3,
    OpReadError = 4,
    OpIrq = 5  // irq_o compared with bit 0 of the data at the op's falling edge
  } op_e;

  string case_dir;
  int ops_fd;
  int reads_fd;
  longint reset_start[$];
  longint reset_end[$];  // first cycle after the end of reset

  function automatic int reset_of(input longint edge_index);
    foreach (reset_start[i]) begin
      if (edge_index >= reset_start[i] && edge_index < reset_end[i]) return i;
    end
    return -1;
  endfunction

  // one transfer, called at a falling edge, returns at the falling edge after pready_i
  // An access phase that starts outside reset must wait once, and one that starts inside a
  // reset must not complete before the first ordinary cycle after it.
  task automatic transfer(input logic is_write, input logic [ApbAddrW-1:0] addr,
                          input logic [31:0] data, input logic [3:0] strb,
                          output logic [31:0] read_data, output logic error,
                          output longint done_edge);
    longint first_edge;
    int in_reset;

    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = is_write;
    paddr_o = addr;
    pwdata_o = is_write ? data : 32'h0;
    pstrb_o = is_write ? strb : 4'h0;
    @(negedge clk_i);
    penable_o = 1'b1;
    first_edge = longint'(cycle_i);
    in_reset = reset_of(first_edge);
    @(posedge clk_i);
    if (pready_i && in_reset < 0)
      $display("TB_ERROR %0d apb access at 0x%03x completed without its wait state", cycle_i,
               addr);
    while (!pready_i) @(posedge clk_i);
    done_edge = longint'(cycle_i);
    if (in_reset >= 0 && done_edge < reset_end[in_reset])
      $display("TB_ERROR %0d apb access at 0x%03x begun in reset completed before cycle %0d",
               done_edge, addr, reset_end[in_reset]);
    read_data = prdata_i;
    error = pslverr_i;
    @(negedge clk_i);
    psel_o = 1'b0;
    penable_o = 1'b0;
  endtask

  initial begin
    int fd;
    longint start;
    longint length;
    longint restart;
    int op;
    int index;
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [3:0] strb;
    int exact;
    logic [31:0] read_data;
    logic error;
    logic expect_error;
    longint done_edge;

    paddr_o = '0;
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
    done_o = 1'b0;
    completed_o = '0;

    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "TB_ERROR no +case given");
    fd = $fopen({case_dir, "/tb_resets.txt"}, "r");
    if (fd == 0) $fatal(1, "TB_ERROR cannot open %s/tb_resets.txt", case_dir);
    while ($fscanf(
        fd, "%d %d %d", start, length, restart
    ) == 3) begin
      reset_start.push_back(start);
      reset_end.push_back(start + length + 2);
    end
    $fclose(fd);

    ops_fd = $fopen({case_dir, "/tb_apb.txt"}, "r");
    if (ops_fd == 0) $fatal(1, "TB_ERROR cannot open %s/tb_apb.txt", case_dir);
    reads_fd = $fopen({case_dir, "/apb_reads.txt"}, "w");
    if (reads_fd == 0) $fatal(1, "TB_ERROR cannot write %s/apb_reads.txt", case_dir);

    // drive at falling edges, where cycle_i already names the coming rising edge
    index = 0;
    @(negedge clk_i);
    while ($fscanf(
        ops_fd, "%d %d %h %h %h %h %d", start, op, addr, data, mask, strb, exact
    ) == 7) begin
      while (longint'(cycle_i) < start) @(negedge clk_i);

      // no operation starts inside a reset unless its cycle is given exactly
      if (exact == 0) begin
        foreach (reset_start[i]) begin
          if (longint'(cycle_i) >= reset_start[i] && longint'(cycle_i) < reset_end[i]) begin
            while (longint'(cycle_i) < reset_end[i]) @(negedge clk_i);
          end
        end
      end

      if (op == OpIrq) begin
        if (irq_i !== data[0])
          $display("TB_ERROR %0d apb op %0d: irq_o %0d, expected %0d", cycle_i, index, irq_i,
                   data[0]);
        index++;
        completed_o = completed_o + 1;
        continue;
      end

      expect_error = (op == OpWriteError) || (op == OpReadError);

      case (op)
        OpWrite, OpWriteError:
        transfer(1'b1, addr[ApbAddrW-1:0], data, strb, read_data, error, done_edge);
        OpRead, OpReadRecord, OpReadError:
        transfer(1'b0, addr[ApbAddrW-1:0], data, strb, read_data, error, done_edge);
        default: $fatal(1, "TB_ERROR unknown APB op %0d", op);
      endcase

      // response checks
      if (error != expect_error)
        $display(
            "TB_ERROR %0d apb op %0d at 0x%03x: PSLVERR %0d, expected %0d",
            cycle_i,
            index,
            addr,
            error,
            expect_error
        );
      if (op == OpRead && (read_data & mask) != (data & mask))
        $display(
            "TB_ERROR %0d apb op %0d read 0x%03x: 0x%08x, expected 0x%08x under mask 0x%08x",
            cycle_i,
            index,
            addr,
            read_data,
            data,
            mask
        );
      if (op == OpReadRecord)
        $fdisplay(reads_fd, "%0d %0d %03x %08x %0d %0d", index, cycle_i, addr, read_data, error,
                  done_edge);

      index++;
      completed_o = completed_o + 1;
    end

    $fclose(reads_fd);
    done_o = 1'b1;
  end

endmodule
