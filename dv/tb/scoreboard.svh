  // ring layout, as firmware programmed it
  localparam int RINGS = 4;
  localparam int RING_REGS = 'h10600;
  localparam int RING_STRIDE = 'h40;
  localparam int RING_BASE_LO = 'h00;
  localparam int RING_BASE_HI = 'h04;
  localparam int RING_SIZE = 'h08;
  localparam int RING_CTRL = 'h0C;
  localparam int RING_CONS = 'h10;
  localparam int RING_PROD = 'h14;
  localparam int RING_DROPS = 'h1C;
  localparam int RING_STATUS = 'h20;

  longint unsigned ring_base[RINGS];
  int ring_log2[RINGS];
  int ring_checked[RINGS];
  int ring_compared[RINGS];
  int ring_mismatches;

  function automatic int ring_slot_bytes(input int ring);
    return ring == 1 ? 128 : 64;
  endfunction

  function automatic int ring_words(input int ring);
    return ring == 1 ? 16 : 8;
  endfunction

  task automatic ring_write(input int ring, input int offset, input logic [31:0] data);
    int address = RING_REGS + RING_STRIDE * ring + offset;
    void'(model_reg_write(address, int'(data), 'hf));
    host.write32(17'(address), data);
  endtask

  task automatic ring_read(input int ring, input int offset, output logic [31:0] data);
    host.read32(17'(RING_REGS + RING_STRIDE * ring + offset), data);
  endtask

  task automatic ring_setup(input int ring, input longint unsigned base, input int log2_slots);
    ring_base[ring] = base;
    ring_log2[ring] = log2_slots;
    ring_checked[ring] = 0;
    ring_compared[ring] = 0;
    ring_write(ring, RING_BASE_LO, 32'(base) & 32'hffff_f000);
    ring_write(ring, RING_BASE_HI, 32'(base >> 32) & 32'hff);
    ring_write(ring, RING_SIZE, 32'(log2_slots));
    ring_write(ring, RING_CONS, 32'd0);
    ring_write(ring, RING_CTRL, 32'd1);
  endtask

  // compare one published record with the model's record of the same key
  task automatic check_record(input int ring, input int index);
    longint unsigned address;
    logic [63:0] words[16];
    int match;
    int slot = index & ((1 << ring_log2[ring]) - 1);

    address = ring_base[ring] + longint'(slot) * longint'(ring_slot_bytes(ring));
    for (int w = 0; w < ring_words(ring); w++) begin
      if (!memory.written(address + 8 * w)) begin
        fail($sformatf("ring %0d record %0d word %0d was published but never written", ring, index, w));
      end
      words[w] = memory.read64(address + 8 * w);
    end

    if (words[0][63:32] != 32'(index)) begin
      fail($sformatf("ring %0d record %0d carries sequence number %0d", ring, index, words[0][63:32]));
    end
    if (words[0][8]) fail($sformatf("ring %0d record %0d carries DROP with no loss", ring, index));

    match = model_find_record(ring, longint'(words[0]), longint'(words[1]));
    if (match < 0) begin
      fail($sformatf("ring %0d record %0d (header %h, index %0d) is not in the model", ring, index, words[0],
                     words[1]));
    end
    for (int w = 0; w < ring_words(ring); w++) begin
      logic [63:0] expected = 64'(model_expected_word(ring, match, w));
      logic [63:0] seen = words[w];
      if (w == 0) seen[63:32] = 32'd0;
      if (seen !== expected) begin
        ring_mismatches++;
        $display("ring %0d record %0d word %0d: seen %h, model %h", ring, index, w, seen, expected);
      end
    end
    if (ring_mismatches != 0) fail($sformatf("ring %0d record %0d differs from the model", ring, index));
    model_mark_matched(ring, match);
    ring_compared[ring]++;
  endtask

  // check every record published since the last call and hand the slots back
  task automatic ring_drain(input int ring);
    logic [31:0] producer;
    logic [31:0] drops;
    logic [31:0] status;
    ring_read(ring, RING_PROD, producer);
    while (ring_checked[ring] != int'(producer)) begin
      check_record(ring, ring_checked[ring]);
      ring_checked[ring]++;
    end
    ring_write(ring, RING_CONS, producer);
    ring_read(ring, RING_DROPS, drops);
    if (drops != 0) fail($sformatf("ring %0d dropped %0d records", ring, drops));
    ring_read(ring, RING_STATUS, status);
    if (status != 32'd0) fail($sformatf("ring %0d status %h, expected running and not halted", ring, status));
  endtask
