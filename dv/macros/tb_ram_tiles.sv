module ram_tiles_check #(
    parameter WIDTH      = 32,
    parameter DEPTH      = 1024,
    parameter ADDR_WIDTH = 10,
    parameter OPERATIONS = 4000
) (
    input      clk,
    output reg done,
    output integer errors
);

  reg en;
  reg we;
  reg [ADDR_WIDTH-1:0] addr;
  reg [WIDTH-1:0] wdata;
  wire [WIDTH-1:0] rdata;

  reg [WIDTH-1:0] expected[0:DEPTH-1];
  reg [WIDTH-1:0] held;
  reg held_valid;
  integer i;
  integer n;

  dm_ram_sp #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic [WIDTH-1:0] random_word;
    integer k;
    begin
      random_word = {WIDTH{1'b0}};
      for (k = 0; k < WIDTH; k = k + 32) begin
        random_word = (random_word << 32) | $urandom;
      end
    end
  endfunction

  // one access a cycle, then compare the held read word
  task automatic access(input bit enable, input bit write, input integer where);
    begin
      en = enable;
      we = write;
      addr = where[ADDR_WIDTH-1:0];
      wdata = random_word();
      @(posedge clk);
      #1;
      if (enable && write) begin
        expected[where] = wdata;
      end
      if (enable && !write) begin
        held = expected[where];
        held_valid = 1'b1;
      end
      if (held_valid && rdata !== held) begin
        errors = errors + 1;
        if (errors <= 5) begin
          $error("%m: address %0d read %h, expected %h", where, rdata, held);
        end
      end
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    held_valid = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = {ADDR_WIDTH{1'b0}};
    wdata = {WIDTH{1'b0}};
    @(posedge clk);

    // fill every word
    for (i = 0; i < DEPTH; i = i + 1) begin
      access(1'b1, 1'b1, i);
    end

    // read back in order, then mixed traffic with idle cycles
    for (i = 0; i < DEPTH; i = i + 1) begin
      access(1'b1, 1'b0, i);
    end
    for (n = 0; n < OPERATIONS; n = n + 1) begin
      i = $urandom_range(DEPTH - 1);
      case ($urandom_range(3))
        0: access(1'b0, $urandom_range(1), i);
        1: access(1'b1, 1'b1, i);
        default: access(1'b1, 1'b0, i);
      endcase
    end
    en = 1'b0;
    done = 1'b1;
  end

endmodule

module ram_tiles_set (
    input clk
);

  localparam CHECKS = 16;
  wire [CHECKS-1:0] done;
  integer errors[0:CHECKS-1];

  // the array shapes of the full build, a deep one with empty rows, and
  // flop arrays below the macro threshold, three of them with depths that are
  // not powers of two
  ram_tiles_check #(619, 16, 4) c0 (clk, done[0], errors[0]);
  ram_tiles_check #(64, 512, 9) c1 (clk, done[1], errors[1]);
  ram_tiles_check #(128, 256, 8) c2 (clk, done[2], errors[2]);
  ram_tiles_check #(64, 192, 8) c3 (clk, done[3], errors[3]);
  ram_tiles_check #(64, 256, 8) c4 (clk, done[4], errors[4]);
  ram_tiles_check #(68, 128, 7) c5 (clk, done[5], errors[5]);
  ram_tiles_check #(68, 512, 9) c6 (clk, done[6], errors[6]);
  ram_tiles_check #(32, 512, 9) c7 (clk, done[7], errors[7]);
  ram_tiles_check #(64, 1024, 10) c8 (clk, done[8], errors[8]);
  ram_tiles_check #(68, 2048, 11) c9 (clk, done[9], errors[9]);
  ram_tiles_check #(32, 13824, 14) c10 (clk, done[10], errors[10]);
  ram_tiles_check #(12, 65536, 16, 20000) c11 (clk, done[11], errors[11]);
  ram_tiles_check #(210, 8, 3) c12 (clk, done[12], errors[12]);
  ram_tiles_check #(64, 48, 6) c13 (clk, done[13], errors[13]);
  ram_tiles_check #(20, 192, 8) c14 (clk, done[14], errors[14]);
  ram_tiles_check #(9, 45, 6) c15 (clk, done[15], errors[15]);

endmodule

module tb_ram_tiles;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  localparam CHECKS = 16;
  integer total;
  integer k;

  // the checks sit below dut, so they start from the random state like any design
  ram_tiles_set dut (.clk(clk));

  initial begin
    wait (&dut.done);
    total = 0;
    for (k = 0; k < CHECKS; k = k + 1) begin
      total = total + dut.errors[k];
    end
    $display("shapes: 619x16 %0d, 64x512 %0d, 128x256 %0d, 68x128 %0d, 32x512 %0d, 64x1024 %0d",
             dut.c0.dut.g_macro.u_tiles.SHAPE, dut.c1.dut.g_macro.u_tiles.SHAPE,
             dut.c2.dut.g_macro.u_tiles.SHAPE, dut.c5.dut.g_macro.u_tiles.SHAPE,
             dut.c7.dut.g_macro.u_tiles.SHAPE, dut.c8.dut.g_macro.u_tiles.SHAPE);
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", total);
    end
    $finish;
  end

  initial begin
    #20000000;
    $error("cycle watchdog: checks did not finish");
    $finish;
  end

endmodule
