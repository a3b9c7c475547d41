// testbench models keep their state in variables updated in program order
/* verilator lint_off BLKSEQ */
module axi_mem #(
    parameter int ADDR_WIDTH = 40,
    parameter int RESET_QUIET_CYCLES = 2
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [           3:0] awid,
    input  logic [ADDR_WIDTH-1:0] awaddr,
    input  logic [           7:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic [           3:0] awcache,
    input  logic [           2:0] awprot,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [          63:0] wdata,
    input  logic [           7:0] wstrb,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    output logic [           3:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready
);
  import dm_tb_pkg::*;

  localparam int BURST_BEATS = 8;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_64 = 3'd3;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct {
    longint unsigned addr;
    int id;
    int len;
    int number;
    longint unsigned accepted;
  } address_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0] strb;
    logic last;
  } beat_t;

  typedef struct {
    int id;
    logic [1:0] resp;
    longint unsigned due;
    longint unsigned addr;
    int number;
  } response_t;

  typedef struct {
    longint unsigned addr;
    logic [1:0] resp;
    int number;
    longint unsigned accepted;
    longint unsigned responded;
  } completion_t;

  // settings, changed by the test between phases
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int b_delay_min = 1;
  int b_delay_max = 1;
  bit write_on_error = 0;
  bit check_wstrb = 1;
  int expected_id = 0;
  int expected_cache = 3;
  int expected_prot = 2;
  logic [1:0] error_resp[int];

  logic [63:0] mem[longint unsigned];
  address_t address_queue[$];
  beat_t beat_queue[$];
  response_t response_queue[$];
  completion_t completions[$];

  int bursts;
  int responses;
  int outstanding;
  int max_outstanding;
  int reset_cycles;
  int dropped_by_reset;

  task automatic configure(input int aw_percent, input int w_percent, input int delay_min,
                           input int delay_max);
    aw_ready_percent = aw_percent;
    w_ready_percent = w_percent;
    b_delay_min = delay_min;
    b_delay_max = delay_max;
  endtask

  // burst numbers count address handshakes from the last reset, from 0
  task automatic inject_error(input int burst_number, input logic [1:0] resp);
    error_resp[burst_number] = resp;
  endtask

  function automatic logic [63:0] read64(input longint unsigned addr);
    if (mem.exists(addr >> 3)) return mem[addr>>3];
    return 64'hdead_beef_dead_beef;
  endfunction

  function automatic bit written(input longint unsigned addr);
    return mem.exists(addr >> 3);
  endfunction

  function automatic void clear();
    mem.delete();
    completions.delete();
  endfunction

  function automatic void write_burst(input address_t address, input beat_t beats[BURST_BEATS]);
    for (int beat = 0; beat < BURST_BEATS; beat++) begin
      longint unsigned word = (address.addr >> 3) + longint'(beat);
      logic [63:0] value = mem.exists(word) ? mem[word] : 64'd0;
      for (int lane = 0; lane < 8; lane++) begin
        if (beats[beat].strb[lane]) value[lane*8+:8] = beats[beat].data[lane*8+:8];
      end
      mem[word] = value;
    end
  endfunction

  // pair address and data in order once a burst has all its beats
  function automatic void drain_bursts();
    while (address_queue.size() > 0 && beat_queue.size() >= address_queue[0].len + 1) begin
      address_t address = address_queue.pop_front();
      beat_t beats[BURST_BEATS];
      response_t response;
      for (int beat = 0; beat <= address.len; beat++) begin
        beat_t current = beat_queue.pop_front();
        if (beat < BURST_BEATS) beats[beat] = current;
        if (current.last != (beat == address.len)) begin
          fail($sformatf("axi_mem: burst %0d at %h has wlast %0d on beat %0d of %0d", address.number,
                         address.addr, current.last, beat, address.len + 1));
        end
      end
      response.id = address.id;
      response.resp = error_resp.exists(address.number) ? error_resp[address.number] : RESP_OKAY;
      response.due = cycle + longint'(urandom_range_int(b_delay_min, b_delay_max));
      response.addr = address.addr;
      response.number = address.number;
      if (response.resp == RESP_OKAY || write_on_error) write_burst(address, beats);
      response_queue.push_back(response);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dropped_by_reset += address_queue.size() + response_queue.size() + int'(bvalid);
      address_queue.delete();
      beat_queue.delete();
      response_queue.delete();
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= 4'd0;
      bresp <= 2'd0;
      bursts = 0;
      responses = 0;
      outstanding = 0;
      reset_cycles++;
      if (reset_cycles > RESET_QUIET_CYCLES && (awvalid === 1'b1 || wvalid === 1'b1)) begin
        fail("axi_mem: the master drives valid during reset");
      end
    end else begin
      reset_cycles = 0;

      if (awvalid && awready) begin
        address_t address;
        address.addr = longint'(awaddr);
        address.id = int'(awid);
        address.len = int'(awlen);
        address.number = bursts;
        address.accepted = cycle;
        if (expected_id >= 0 && int'(awid) != expected_id) begin
          fail($sformatf("axi_mem: awid %0d, expected %0d", awid, expected_id));
        end
        if (expected_cache >= 0 && int'(awcache) != expected_cache) begin
          fail($sformatf("axi_mem: awcache %b, expected %b", awcache, 4'(expected_cache)));
        end
        if (expected_prot >= 0 && int'(awprot) != expected_prot) begin
          fail($sformatf("axi_mem: awprot %b, expected %b", awprot, 3'(expected_prot)));
        end
        address_queue.push_back(address);
        bursts++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end

      if (wvalid && wready) begin
        beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        beat_queue.push_back(beat);
      end

      drain_bursts();

      if (bvalid && bready) begin
        completion_t done;
        response_t response;
        response = response_queue.pop_front();
        done.addr = response.addr;
        done.resp = response.resp;
        done.number = response.number;
        done.responded = cycle;
        completions.push_back(done);
        responses++;
        outstanding--;
      end

      if ((!bvalid || bready) && response_queue.size() > 0 && response_queue[0].due <= cycle) begin
        bvalid <= 1'b1;
        bid <= 4'(response_queue[0].id);
        bresp <= response_queue[0].resp;
      end else if (bvalid && bready) begin
        bvalid <= 1'b0;
      end

      awready <= chance(aw_ready_percent);
      wready <= chance(w_ready_percent);
    end
  end

  // protocol checks on the master
  property p_aw_stable;
    @(posedge clk) disable iff (!rst_n)
    awvalid && !awready |=> awvalid && $stable(
        {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
    );
  endproperty
  a_aw_stable :
  assert property (p_aw_stable)
  else fail("axi_mem: AW changed or dropped while valid and not ready");

  property p_w_stable;
    @(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast});
  endproperty
  a_w_stable :
  assert property (p_w_stable)
  else fail("axi_mem: W changed or dropped while valid and not ready");

  property p_aw_shape;
    @(posedge clk) disable iff (!rst_n)
    awvalid |-> awlen == 8'(BURST_BEATS - 1) && awsize == SIZE_64 && awburst == BURST_INCR;
  endproperty
  a_aw_shape :
  assert property (p_aw_shape)
  else fail($sformatf("axi_mem: burst len %0d size %0d type %0d", awlen, awsize, awburst));

  property p_aw_4k;
    @(posedge clk) disable iff (!rst_n)
    awvalid |-> ({1'b0, awaddr[11:0]} + 13'(8 * (int'(awlen) + 1))) <= 13'd4096 && awaddr[2:0] == 3'd0;
  endproperty
  a_aw_4k :
  assert property (p_aw_4k)
  else fail($sformatf("axi_mem: burst at %h crosses 4 KB or is unaligned", awaddr));

  property p_wstrb_full;
    @(posedge clk) disable iff (!rst_n) wvalid && check_wstrb |-> wstrb == 8'hff;
  endproperty
  a_wstrb_full :
  assert property (p_wstrb_full)
  else fail($sformatf("axi_mem: partial strobe %h", wstrb));

  property p_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown({awvalid, wvalid, bready});
  endproperty
  a_known :
  assert property (p_known)
  else fail("axi_mem: unknown valid or ready from the master");

  property p_aw_payload_known;
    @(posedge clk) disable iff (!rst_n) awvalid |-> !$isunknown({awaddr, awlen, awsize, awburst, awid});
  endproperty
  a_aw_payload_known :
  assert property (p_aw_payload_known)
  else fail("axi_mem: unknown AW payload while valid");

  property p_w_payload_known;
    @(posedge clk) disable iff (!rst_n) wvalid |-> !$isunknown({wdata, wstrb, wlast});
  endproperty
  a_w_payload_known :
  assert property (p_w_payload_known)
  else fail("axi_mem: unknown W payload while valid");

endmodule
