module dm_dma_fifo #(
    parameter WIDTH   = 64,
    parameter DEPTH   = 8,
    parameter COUNT_W = 4
) (
    input                clk,
    input                rst_n,
    input                push,
    input  [  WIDTH-1:0] push_data,
    input                pop,
    output               head_valid,
    output [  WIDTH-1:0] head_data,
    output [COUNT_W-1:0] count
);

  // entry 0 is the head, so the outputs come straight from flops
  reg     [WIDTH*DEPTH-1:0] entries_reg;
  reg     [WIDTH*DEPTH-1:0] entries_next;
  reg     [    COUNT_W-1:0] count_reg;
  reg     [    COUNT_W-1:0] count_next;
  reg     [    COUNT_W-1:0] write_index;
  integer                   i;

  always @(*) begin
    entries_next = entries_reg;
    write_index  = count_reg;
    if (pop) begin
      entries_next = {{WIDTH{1'b0}}, entries_reg[WIDTH*DEPTH-1:WIDTH]};
      write_index  = count_reg - 1'b1;
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (push && write_index == i[COUNT_W-1:0]) begin
        entries_next[i*WIDTH+:WIDTH] = push_data;
      end
    end
  end

  always @(*) begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    entries_reg <= entries_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  assign head_valid = count_reg != {COUNT_W{1'b0}};
  assign head_data  = entries_reg[WIDTH-1:0];
  assign count      = count_reg;

endmodule
