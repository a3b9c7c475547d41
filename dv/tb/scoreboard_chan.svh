  // bump-jump and sync units in the model
  import "DPI-C" function void model_chan_command(input int channel, input int command);
  import "DPI-C" function int model_bj_status(input int channel);
  import "DPI-C" function int model_bj_failures();
  import "DPI-C" function int model_sync_status(input int channel);
  import "DPI-C" function int model_sync_slews();
  import "DPI-C" function void model_sync_slew_arrival(input longint index);
  import "DPI-C" function int model_sync_request_unseen();
  import "DPI-C" function int model_sync_open_symbols(input int channel);
  import "DPI-C" function longint model_sync_next_number(input int channel);
  import "DPI-C" function int model_channel_state(input int channel);
  import "DPI-C" function int model_apply_pending(input int channel);
  import "DPI-C" function int model_chan_faults();
  import "DPI-C" function string model_chan_fault_reason();

  localparam int EVT_BJ_JUMP = 'h30;
  localparam int EVT_BJ_PASSED = 'h31;
  localparam int EVT_BJ_FAILED = 'h32;
  localparam int EVT_SYNC_GAINED = 'h40;
  localparam int EVT_POLARITY = 'h43;
  localparam int REC_SYMBOL = 5;

  // event-ring records as published, kept for the tests' own checks
  typedef struct {
    int kind;
    int code;
    int channel;
    longint unsigned index;
    logic [63:0] words[8];
  } chan_record_t;

  chan_record_t chan_records[$];
  int chan_scanned;

  // dump-ring headers as published
  typedef struct {
    int channel;
    logic [63:0] header;
    longint unsigned first;
    longint unsigned length;
    logic [63:0] position;
    logic [63:0] chip;
    logic [63:0] loop_word;
    logic [63:0] prompt;
    logic [63:0] statistics;
  } chan_dump_t;

  chan_dump_t chan_dumps[$];
  int chan_dumps_scanned;

  // call after every drain of rings 1 and 3, whose sizes keep every slot until its scan
  task automatic chan_scan();
    logic [63:0] words[16];
    while (ring_log2[3] != 0 && chan_scanned < ring_checked[3]) begin
      chan_record_t record;
      ring_record(3, chan_scanned, words);
      record.kind = int'(words[0][3:0]);
      record.code = int'(words[0][23:16]);
      record.channel = int'(words[0][31:24]);
      record.index = words[1];
      foreach (record.words[w]) record.words[w] = words[w];
      chan_records.push_back(record);
      chan_scanned++;
    end
    while (ring_log2[1] != 0 && chan_dumps_scanned < ring_checked[1]) begin
      chan_dump_t dump;
      ring_record(1, chan_dumps_scanned, words);
      dump.channel = int'(words[0][23:16]);
      dump.header = words[0];
      dump.first = words[1];
      dump.length = longint'(words[2][17:0]);
      dump.position = words[2];
      dump.chip = words[4];
      dump.loop_word = words[14];
      dump.prompt = words[7];
      dump.statistics = words[13];
      chan_dumps.push_back(dump);
      chan_dumps_scanned++;
    end
  endtask

  function automatic int chan_event_count(input int channel, input int code);
    int count = 0;
    foreach (chan_records[k]) count += int'(chan_records[k].kind == 4 && chan_records[k].channel == channel &&
                                            chan_records[k].code == code);
    return count;
  endfunction

  // index of the first event of a code on a channel, or -1
  function automatic longint chan_event_index(input int channel, input int code);
    foreach (chan_records[k]) begin
      if (chan_records[k].kind == 4 && chan_records[k].channel == channel && chan_records[k].code == code) begin
        return longint'(chan_records[k].index);
      end
    end
    return -1;
  endfunction

  function automatic void chan_verdict();
    if (model_chan_faults() != 0) fail($sformatf("reference model: %s", model_chan_fault_reason()));
  endfunction
