module dm_dma_ring_formal #(
    parameter int GROUP = 1
) (
    input        clk,
    input        rst_n,
    input [ 4:0] ring_size,
    input        ring_enable,
    input        ring_restart,
    input        consume,
    input        request,
    input        two_units,
    input [ 2:0] queue_drop,
    input        respond,
    input [ 1:0] resp_code
);

  localparam int SIZE_MAX = 2;
  localparam int ALLOC_GAP = 8;
  localparam int UNITS = 8;

  wire        can_alloc;
  wire [15:0] slot;
  wire [31:0] seq_number;
  wire        drop_flag;
  wire        generation;
  wire [31:0] ring_prod;
  wire [31:0] ring_alloc;
  wire [31:0] ring_drops;
  wire        ring_halted;
  wire        ring_stopped;
  wire [31:0] ring_fail;
  wire [ 1:0] ring_resp;
  wire        irq_coal_set;
  wire        irq_halt_set;
  logic [31:0] ring_cons;

  // reset in the first cycle
  logic past_valid = 1'b0;
  logic past_rst_n = 1'b0;
  logic [1:0] since_reset = 2'd0;
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst_n <= rst_n;
    if (!rst_n) since_reset <= 2'd0;
    else if (since_reset != 2'd3) since_reset <= since_reset + 1'b1;
  end

  assume_reset_first :
  assume property (@(posedge clk) past_valid || !rst_n);

  wire checking = past_valid && past_rst_n && rst_n;

  // a ring of 1, 2 or 4 slots, fixed for the run
  logic [4:0] past_size;
  always_ff @(posedge clk) past_size <= ring_size;

  assume_size :
  assume property (@(posedge clk) ring_size <= SIZE_MAX && (!past_valid || ring_size == past_size));

  // units in flight, answered in order: generation and last unit of each
  logic [UNITS-1:0] unit_gen;
  logic [UNITS-1:0] unit_last;
  logic [3:0] units;
  logic [3:0] gap;
  wire room_for_record = units <= 4'(UNITS - 2);
  wire decide = request && gap == '0 && room_for_record;
  wire alloc = decide && can_alloc;
  wire alloc_drop = decide && !can_alloc;
  wire resp_valid = respond && units != '0;
  wire resp_gen = unit_gen[0];
  wire resp_last = unit_last[0];

  // allocator: decisions at least ALLOC_GAP cycles after an allocation
  always_ff @(posedge clk) begin
    if (!rst_n) gap <= '0;
    else if (alloc) gap <= 4'(ALLOC_GAP - 1);
    else if (gap != '0) gap <= gap - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      units <= '0;
    end else begin
      logic [UNITS-1:0] gen_next;
      logic [UNITS-1:0] last_next;
      logic [3:0] count_next;
      gen_next   = unit_gen;
      last_next  = unit_last;
      count_next = units;
      if (resp_valid) begin
        gen_next   = gen_next >> 1;
        last_next  = last_next >> 1;
        count_next = count_next - 1'b1;
      end
      if (alloc) begin
        if (two_units) begin
          gen_next[count_next]  = generation;
          last_next[count_next] = 1'b0;
          count_next            = count_next + 1'b1;
        end
        gen_next[count_next]  = generation;
        last_next[count_next] = 1'b1;
        count_next            = count_next + 1'b1;
      end
      unit_gen  <= gen_next;
      unit_last <= last_next;
      units     <= count_next;
    end
  end

  // firmware consumes published records only, one at a time
  always_ff @(posedge clk) begin
    if (!rst_n) ring_cons <= '0;
    else if (consume && ring_cons != ring_prod) ring_cons <= ring_cons + 1'b1;
  end

  dm_dma_ring dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_valid(1'b0),
      .ring_size   (ring_size),
      .ring_enable (ring_enable),
      .ring_restart(ring_restart),
      .ring_cons   (ring_cons),
      .coal_count  (16'd0),
      .coal_time   (32'd0),
      .coal_clear  (1'b0),
      .alloc       (alloc),
      .alloc_drop  (alloc_drop),
      .queue_drop  (queue_drop),
      .resp_valid  (resp_valid),
      .resp_gen    (resp_gen),
      .resp_last   (resp_last),
      .resp_code   (resp_code),
      .can_alloc   (can_alloc),
      .slot        (slot),
      .seq_number  (seq_number),
      .drop_flag   (drop_flag),
      .generation  (generation),
      .ring_prod   (ring_prod),
      .ring_alloc  (ring_alloc),
      .ring_drops  (ring_drops),
      .ring_halted (ring_halted),
      .ring_stopped(ring_stopped),
      .ring_fail   (ring_fail),
      .ring_resp   (ring_resp),
      .irq_coal_set(irq_coal_set),
      .irq_halt_set(irq_halt_set)
  );

  // reference state from the ring rules
  wire [32:0] slots = 33'd1 << ring_size;
  wire        current = resp_gen == generation;
  wire        okay = !resp_code[1];
  wire        publish = resp_valid && resp_last && current && okay;
  wire        fail = resp_valid && current && !okay;
  wire        lost = resp_valid && resp_last && !(current && okay);
  wire [2:0]  losses = 3'(queue_drop[0]) + 3'(queue_drop[1]) + 3'(queue_drop[2]) +
                       3'(alloc_drop) + 3'(lost);

  logic [31:0] alloc_before;
  logic [31:0] alloc_used;
  logic [31:0] cons_before;
  logic [31:0] cons_used;
  logic [31:0] drops_model;
  logic [ 2:0] losses_before;
  logic        pending_model;
  logic [31:0] prod_before;
  logic        publish_before;
  always_ff @(posedge clk) begin
    alloc_before   <= ring_alloc;
    alloc_used     <= alloc_before;
    cons_before    <= ring_cons;
    cons_used      <= cons_before;
    prod_before    <= ring_prod;
    publish_before <= publish;
    if (!rst_n) begin
      drops_model   <= '0;
      losses_before <= '0;
      pending_model <= 1'b0;
    end else begin
      losses_before <= losses;
      drops_model   <= drops_model + 32'(losses_before);
      pending_model <= (pending_model && !alloc) || (|queue_drop) || alloc_drop || fail;
    end
  end

  // the write pointer never passes the read pointer, and P stays between C and A
  if (GROUP == 1) begin : g_assert_ring_bound
    assert_ring_bound :
    assert property (@(posedge clk) !checking || ring_alloc - ring_cons <= slots[31:0]);
  end

  if (GROUP == 1) begin : g_assert_prod_between
    assert_prod_between :
    assert property (@(posedge clk) !checking || ring_prod - ring_cons <= ring_alloc - ring_cons);
  end

  // allocation rule, on the indices of two cycles before
  if (GROUP == 2) begin : g_assert_can_alloc
    assert_can_alloc :
    assert property (@(posedge clk) !checking || since_reset < 2'd2 ||
                     can_alloc == (ring_enable && !ring_halted && alloc_used - cons_used < slots[31:0]));
  end

  // every loss counted, two cycles later, and flagged on the next record
  if (GROUP == 3) begin : g_assert_drops
    assert_drops :
    assert property (@(posedge clk) !checking || ring_drops == drops_model);
  end

  if (GROUP == 3) begin : g_assert_drop_flag
    assert_drop_flag :
    assert property (@(posedge clk) !checking || !alloc || drop_flag == pending_model);
  end

  // induction helpers: A - P counts the current records in flight, stale
  // units are answered before current ones, and the fullness pipeline holds
  // A - C of the cycles before
  logic [3:0] current_records;
  always_comb begin
    current_records = '0;
    for (int u = 0; u < UNITS; u++) begin
      if (u < units && unit_last[u] && unit_gen[u] == generation) current_records = current_records + 1'b1;
    end
  end

  if (GROUP == 1) begin : g_assert_helpers
    assert_units :
    assert property (@(posedge clk) !checking || units <= 4'(UNITS));

    assert_current_records :
    assert property (@(posedge clk) !checking || ring_alloc - ring_prod == 32'(current_records));

    assert_mask :
    assert property (@(posedge clk) !checking || dut.mask_reg == 16'(slots - 1'b1));

    for (genvar u = 0; u + 1 < UNITS; u++) begin : g_stale_first
      assert_stale_first :
      assert property (@(posedge clk) !checking || u + 1 >= units || unit_gen[u] != generation ||
                       unit_gen[u + 1] == generation);
    end

    assert_fullness :
    assert property (@(posedge clk) !checking || since_reset < 2'd2 ||
                     dut.room_reg == (alloc_used - cons_used < slots[31:0]));
  end

  // P advances by one on each publishing response and on nothing else
  if (GROUP == 1) begin : g_assert_publish
    assert_publish :
    assert property (@(posedge clk) !checking || ring_prod == prod_before + 32'(publish_before));
  end

  if (GROUP == 1) begin : g_assert_slot
    assert_slot :
    assert property (@(posedge clk) !checking || slot == (ring_alloc[15:0] & 16'(slots - 1'b1)));
  end

endmodule
