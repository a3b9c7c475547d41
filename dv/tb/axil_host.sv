// testbench models keep their state in variables updated in program order
/* verilator lint_off BLKSEQ */
module axil_host #(
    parameter int ADDR_WIDTH = 17
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic [ADDR_WIDTH-1:0] awaddr,
    output logic [           2:0] awprot,
    output logic                  awvalid,
    input  logic                  awready,
    output logic [          31:0] wdata,
    output logic [           3:0] wstrb,
    output logic                  wvalid,
    input  logic                  wready,
    input  logic [           1:0] bresp,
    input  logic                  bvalid,
    output logic                  bready,
    output logic [ADDR_WIDTH-1:0] araddr,
    output logic [           2:0] arprot,
    output logic                  arvalid,
    input  logic                  arready,
    input  logic [          31:0] rdata,
    input  logic [           1:0] rresp,
    input  logic                  rvalid,
    output logic                  rready,
    input  logic                  irq
);
  import dm_tb_pkg::*;
  import "DPI-C" function int model_reg_write_cycle(input int address, input int data, input int strb,
                                                    input longint index, input longint handshake);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int TIMEOUT_CYCLES = 20000;

  int valid_delay_max = 3;
  int ready_delay_min = 0;
  int ready_delay_max = 3;
  axil_access_t log[$];
  bit log_enable = 1;
  int irq_edges;
  event irq_rise;
  bit busy;
  bit write_open;
  bit read_open;

  initial begin
    awaddr = '0;
    awprot = 3'd0;
    awvalid = 1'b0;
    wdata = 32'd0;
    wstrb = 4'd0;
    wvalid = 1'b0;
    bready = 1'b0;
    araddr = '0;
    arprot = 3'd0;
    arvalid = 1'b0;
    rready = 1'b0;
  end

  task automatic set_delays(input int valid_max, input int ready_max);
    valid_delay_max = valid_max;
    ready_delay_max = ready_max;
  endtask

  task automatic acquire();
    while (busy) @(negedge clk);
    busy = 1;
  endtask

  // every step runs on the falling edge, so inputs are settled and outputs
  // are stable at the next rising edge, where the handshake happens
  // with to_model set, the write reaches the reference model as soon as both of its handshakes are known to fall
  // on the coming rising edge, ahead of its response
  task automatic write(input logic [ADDR_WIDTH-1:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output axil_access_t access, input bit to_model = 1'b0);
    int address_delay = urandom_range_int(0, valid_delay_max);
    int data_delay = urandom_range_int(0, valid_delay_max);
    int response_delay = urandom_range_int(ready_delay_min, ready_delay_max);
    bit address_done = 0;
    bit data_done = 0;
    bit response_done = 0;
    bit handshake_told = 0;
    int waited = 0;

    acquire();
    access.write = 1;
    access.addr = addr;
    access.data = data;
    access.strb = strb;
    access.aborted = 0;
    access.to_model = 0;
    write_open = 1;
    @(negedge clk);
    while (!response_done) begin
      if (!rst_n) begin
        access.aborted = 1;
        break;
      end
      if (!address_done && address_delay == 0) begin
        awaddr = addr;
        awprot = 3'd0;
        awvalid = 1'b1;
      end
      if (!data_done && data_delay == 0) begin
        wdata = data;
        wstrb = strb;
        wvalid = 1'b1;
      end
      if (address_done && data_done && response_delay == 0) bready = 1'b1;
      #1;
      if (bvalid === 1'b1 && !(address_done && data_done)) begin
        fail($sformatf("axil_host: write response at %h before both handshakes", addr));
      end
      if (awvalid && awready === 1'b1) begin
        address_done = 1;
        access.address_cycle = cycle + 1;
      end
      if (wvalid && wready === 1'b1) begin
        data_done = 1;
        access.data_cycle = cycle + 1;
      end
      if (address_done && data_done && !handshake_told) begin
        handshake_told = 1;
        if (to_model) begin
          longint handshake = longint'(access.address_cycle > access.data_cycle ? access.address_cycle :
                                                                                  access.data_cycle) - 1;
          void'(model_reg_write_cycle(int'(addr), int'(data), int'(strb), model_fe_index_at(handshake), handshake));
          access.to_model = 1;
        end
      end
      if (bready && bvalid === 1'b1) begin
        response_done = 1;
        access.resp = bresp;
        access.response_cycle = cycle + 1;
      end
      @(negedge clk);
      if (address_done) awvalid = 1'b0;
      if (data_done) wvalid = 1'b0;
      if (response_done) bready = 1'b0;
      if (address_delay > 0) address_delay--;
      if (data_delay > 0) data_delay--;
      if (address_done && data_done && response_delay > 0) response_delay--;
      if (++waited > TIMEOUT_CYCLES) fail($sformatf("axil_host: write to %h never completed", addr));
    end
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    write_open = 0;
    if (log_enable) log.push_back(access);
    busy = 0;
  endtask

  task automatic read(input logic [ADDR_WIDTH-1:0] addr, output axil_access_t access);
    int address_delay = urandom_range_int(0, valid_delay_max);
    int data_delay = urandom_range_int(ready_delay_min, ready_delay_max);
    bit address_done = 0;
    bit data_done = 0;
    int waited = 0;

    acquire();
    access.write = 0;
    access.addr = addr;
    access.strb = 4'd0;
    access.aborted = 0;
    read_open = 1;
    @(negedge clk);
    while (!data_done) begin
      if (!rst_n) begin
        access.aborted = 1;
        break;
      end
      if (!address_done && address_delay == 0) begin
        araddr = addr;
        arprot = 3'd0;
        arvalid = 1'b1;
      end
      if (address_done && data_delay == 0) rready = 1'b1;
      #1;
      if (rvalid === 1'b1 && !address_done) fail($sformatf("axil_host: read data at %h before the address", addr));
      if (arvalid && arready === 1'b1) begin
        address_done = 1;
        access.address_cycle = cycle + 1;
      end
      if (rready && rvalid === 1'b1) begin
        data_done = 1;
        access.data = rdata;
        access.resp = rresp;
        access.response_cycle = cycle + 1;
        access.data_cycle = access.response_cycle;
      end
      @(negedge clk);
      if (address_done) arvalid = 1'b0;
      if (data_done) rready = 1'b0;
      if (address_delay > 0) address_delay--;
      if (address_done && data_delay > 0) data_delay--;
      if (++waited > TIMEOUT_CYCLES) fail($sformatf("axil_host: read of %h never completed", addr));
    end
    arvalid = 1'b0;
    rready = 1'b0;
    read_open = 0;
    if (log_enable) log.push_back(access);
    busy = 0;
  endtask

  // a write and a read issued together, each valid raised after its own delay in cycles, so
  // that the read can meet the write in any cycle of its handshakes; both responses are
  // taken as soon as they come
  task automatic write_and_read(input logic [ADDR_WIDTH-1:0] write_addr, input logic [31:0] data,
                                input logic [ADDR_WIDTH-1:0] read_addr, input int aw_delay,
                                input int w_delay, input int ar_delay, output axil_access_t write_access,
                                output axil_access_t read_access);
    bit address_done = 0;
    bit data_done = 0;
    bit response_done = 0;
    bit read_address_done = 0;
    bit read_done = 0;
    int waited = 0;

    acquire();
    write_access.write = 1;
    write_access.addr = write_addr;
    write_access.data = data;
    write_access.strb = 4'hf;
    write_access.aborted = 0;
    read_access.write = 0;
    read_access.addr = read_addr;
    read_access.strb = 4'd0;
    read_access.aborted = 0;
    write_open = 1;
    read_open = 1;
    @(negedge clk);
    while (!response_done || !read_done) begin
      if (!rst_n) begin
        write_access.aborted = !response_done;
        read_access.aborted = !read_done;
        break;
      end
      if (!address_done && aw_delay == 0) begin
        awaddr = write_addr;
        awprot = 3'd0;
        awvalid = 1'b1;
      end
      if (!data_done && w_delay == 0) begin
        wdata = data;
        wstrb = 4'hf;
        wvalid = 1'b1;
      end
      if (!read_address_done && ar_delay == 0) begin
        araddr = read_addr;
        arprot = 3'd0;
        arvalid = 1'b1;
      end
      bready = address_done && data_done && !response_done;
      rready = read_address_done && !read_done;
      #1;
      if (bvalid === 1'b1 && !(address_done && data_done)) begin
        fail($sformatf("axil_host: write response at %h before both handshakes", write_addr));
      end
      if (rvalid === 1'b1 && !read_address_done) begin
        fail($sformatf("axil_host: read data at %h before the address", read_addr));
      end
      if (awvalid && awready === 1'b1) begin
        address_done = 1;
        write_access.address_cycle = cycle + 1;
      end
      if (wvalid && wready === 1'b1) begin
        data_done = 1;
        write_access.data_cycle = cycle + 1;
      end
      if (bready && bvalid === 1'b1) begin
        response_done = 1;
        write_access.resp = bresp;
        write_access.response_cycle = cycle + 1;
      end
      if (arvalid && arready === 1'b1) begin
        read_address_done = 1;
        read_access.address_cycle = cycle + 1;
      end
      if (rready && rvalid === 1'b1) begin
        read_done = 1;
        read_access.data = rdata;
        read_access.resp = rresp;
        read_access.response_cycle = cycle + 1;
        read_access.data_cycle = read_access.response_cycle;
      end
      @(negedge clk);
      if (address_done) awvalid = 1'b0;
      if (data_done) wvalid = 1'b0;
      if (read_address_done) arvalid = 1'b0;
      bready = 1'b0;
      rready = 1'b0;
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
      if (ar_delay > 0) ar_delay--;
      if (++waited > TIMEOUT_CYCLES) fail($sformatf("axil_host: write to %h with a read never completed", write_addr));
    end
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    write_open = 0;
    read_open = 0;
    if (log_enable) begin
      log.push_back(write_access);
      log.push_back(read_access);
    end
    busy = 0;
  endtask

  task automatic write32(input logic [ADDR_WIDTH-1:0] addr, input logic [31:0] data);
    axil_access_t access;
    write(addr, data, 4'hf, access);
    if (!access.aborted && access.resp !== RESP_OKAY) begin
      fail($sformatf("axil_host: write %h to %h answered %0d", data, addr, access.resp));
    end
  endtask

  task automatic read32(input logic [ADDR_WIDTH-1:0] addr, output logic [31:0] data);
    axil_access_t access;
    read(addr, access);
    data = access.data;
    if (!access.aborted && access.resp !== RESP_OKAY) begin
      fail($sformatf("axil_host: read of %h answered %0d", addr, access.resp));
    end
    if (!access.aborted && $isunknown(access.data)) fail($sformatf("axil_host: read of %h is unknown", addr));
  endtask

  task automatic expect_write_resp(input logic [ADDR_WIDTH-1:0] addr, input logic [31:0] data,
                                   input logic [1:0] resp);
    axil_access_t access;
    write(addr, data, 4'hf, access);
    if (access.resp !== resp) begin
      fail($sformatf("axil_host: write to %h answered %0d, expected %0d", addr, access.resp, resp));
    end
  endtask

  task automatic expect_read_resp(input logic [ADDR_WIDTH-1:0] addr, input logic [1:0] resp);
    axil_access_t access;
    read(addr, access);
    if (access.resp !== resp) begin
      fail($sformatf("axil_host: read of %h answered %0d, expected %0d", addr, access.resp, resp));
    end
  endtask

  task automatic wait_irq(input int timeout_cycles, output bit seen);
    seen = 0;
    for (int waited = 0; waited < timeout_cycles; waited++) begin
      if (irq === 1'b1) begin
        seen = 1;
        break;
      end
      @(posedge clk);
    end
  endtask

  logic irq_last;
  always @(posedge clk) begin
    irq_last <= irq;
    if (rst_n && irq === 1'b1 && irq_last !== 1'b1) begin
      irq_edges++;
      ->irq_rise;
    end
  end

  // responses from the slave
  property p_b_stable;
    @(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(bresp);
  endproperty
  a_b_stable :
  assert property (p_b_stable)
  else fail("axil_host: B changed or dropped while valid and not ready");

  property p_r_stable;
    @(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable({rdata, rresp});
  endproperty
  a_r_stable :
  assert property (p_r_stable)
  else fail("axil_host: R changed or dropped while valid and not ready");

  property p_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown({awready, wready, bvalid, arready, rvalid, irq});
  endproperty
  a_known :
  assert property (p_known)
  else fail("axil_host: unknown ready, valid or irq from the slave");

  // a response that nobody asked for
  always @(negedge clk) begin
    if (rst_n && bvalid === 1'b1 && !write_open) fail("axil_host: write response without a write");
    if (rst_n && rvalid === 1'b1 && !read_open) fail("axil_host: read data without a read");
  end

endmodule
