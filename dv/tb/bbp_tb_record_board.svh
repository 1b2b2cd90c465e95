// Record buffer reader and scoreboard

class record_board;
  axi_mem mem;
  chandle model;

  logic [AXI_ADDR_W-1:0] base;
  longint unsigned size;
  longint unsigned read_index;

  // Counts by record type
  int unsigned seen[REC_TYPES+1];
  int unsigned matched[REC_TYPES+1];
  int unsigned skipped[REC_TYPES+1];

  // Decoded correlation records
  typedef struct {
    int unsigned           channel;
    int unsigned           flags;
    logic [31:0]           word1;
    longint unsigned       time_stamp;
    logic [AXI_DATA_W-1:0] beats[$];
  } record_t;
  record_t history[$];
  bit keep_history = 1'b1;

  // Drops allowed
  bit allow_drops;

  // Decoded result records
  typedef struct {
    int unsigned     slot;
    int unsigned     flags;
    int unsigned     code_phase;
    int              bin;
    int unsigned     exponent;
    longint unsigned snap_index;
    int unsigned     snap_phase;
    longint unsigned peak;
    longint unsigned previous;
    longint unsigned next;
    longint unsigned second;
    int unsigned     second_phase;
    longint unsigned sum;
    longint unsigned cycles;
    longint unsigned before_peak;
    longint unsigned after_peak;
    int unsigned     refined_phase;
    int              refined_doppler;
    int unsigned     peak_phase;
    int unsigned     length;
    longint unsigned offset;
    int unsigned     arrival;
  } acq_result_t;
  acq_result_t acq_results[$];

  // Surface records
  typedef logic [AXI_DATA_W-1:0] beat_list_t[$];
  beat_list_t acq_surfaces[$];
  int unsigned acq_surface_arrival[$];
  // Held measurement records
  // They wait for the design's choice of the update that serves a command, which later correlation
  // records tell.
  record_t deferred[$];
  int unsigned deferred_total;

  function new(axi_mem memory, chandle handle);
    mem   = memory;
    model = handle;
  endfunction

  function void set_buffer(logic [AXI_ADDR_W-1:0] buffer_base, longint unsigned buffer_bytes);
    base = buffer_base;
    size = buffer_bytes;
    read_index = 0;
  endfunction

  function logic [AXI_DATA_W-1:0] beat_at(longint unsigned offset);
    return mem.read_word(base + AXI_ADDR_W'(offset % size));
  endfunction

  // Consume an unseen record
  function void skip_expected(int unsigned rec_type, int unsigned channel);
    bit [127:0] beat;
    int length = bbp_model_expect_beat(model, int'(rec_type), int'(channel), 0, beat);
    for (int k = 0; k < length; k++) begin
      void'(bbp_model_expect_beat(model, int'(rec_type), int'(channel), k, beat));
      void'(bbp_model_record_beat(model, beat));
    end
    void'(bbp_model_record_check(model));
    skipped[rec_type]++;
  endfunction

  // Check one record
  function longint unsigned check_record(longint unsigned offset, longint unsigned available);
    logic [AXI_DATA_W-1:0] header = beat_at(offset);
    int unsigned rec_type = header[7:0];
    int unsigned length = header[15:8];
    int unsigned channel = header[23:16];
    record_t record;

    if ($isunknown(header) || length == 0 || 16 * length > available) begin
      tb_log::fail($sformatf(
                   "record at offset 0x%0h: bad header %032h with %0d bytes published",
                   offset,
                   header,
                   available
                   ));
      return available;
    end
    if (rec_type < 1 || rec_type > REC_TYPES) begin
      tb_log::fail($sformatf("record at offset 0x%0h: unknown type %0d", offset, rec_type));
      return 16 * length;
    end
    seen[rec_type]++;

    // Sample the record for coverage
    begin
      beat_list_t beats;
      for (int unsigned k = 0; k < length; k++) beats.push_back(beat_at(offset + 16 * k));
      tb_coverage::current.record_seen(beats);
    end

    // Keep acquisition records aside
    // The model does not predict them.
    if (rec_type == ACQ_REC_RESULT || rec_type == ACQ_REC_SURFACE) begin
      beat_list_t beats;
      for (int unsigned k = 0; k < length; k++) beats.push_back(beat_at(offset + 16 * k));
      if (rec_type == ACQ_REC_RESULT) begin
        acq_result_t decoded = decode_acq_result(beats, offset);
        decoded.arrival = total();
        acq_results.push_back(decoded);
      end else begin
        acq_surfaces.push_back(beats);
        acq_surface_arrival.push_back(total());
      end
      return 16 * length;
    end

    // Skip dropped records
    // The model queues records only as far as it has run, so it runs up to this record first.
    if (allow_drops) begin
      void'(bbp_model_run_to(model, longint'(header[127:64]) + 1));
      repeat (4096) begin
        bit [127:0] want;
        if (bbp_model_expect_beat(model, int'(rec_type), int'(channel), 0, want) < 0) break;
        if (want[127:64] >= header[127:64]) break;
        skip_expected(rec_type, channel);
      end
    end

    // Compare with the model
    record.channel = channel;
    record.flags = header[31:24];
    record.word1 = header[63:32];
    record.time_stamp = header[127:64];
    for (int unsigned k = 0; k < length; k++) begin
      bit [127:0] beat = beat_at(offset + 16 * k);
      record.beats.push_back(beat);
    end
    if (rec_type != REC_CORR && (deferred.size() > 0 || !model_ready(record))) begin
      deferred.push_back(record);
      deferred_total++;
    end else begin
      judge(record);
    end
    release_deferred();
    return 16 * length;
  endfunction

  // Compare one record
  function void judge(record_t record);
    int unsigned rec_type = record.beats[0][7:0];
    string errors;
    int result;
    foreach (record.beats[k]) void'(bbp_model_record_beat(model, record.beats[k]));
    result = bbp_model_record_check(model);
    if (result == 1) matched[rec_type]++;
    if (result == 1 && rec_type == REC_CORR) begin
      tb_coverage::current.corr_matched(record.channel, record.beats);
    end
    tb_log::check(result == 1, $sformatf(
                  "record type %0d channel %0d time %0d: %s",
                  rec_type,
                  record.channel,
                  record.time_stamp,
                  bbp_model_diff(
                      model
                  )
                  ));
    errors = bbp_model_error(model);
    tb_log::check(errors == "", $sformatf("command timing: %s", errors));
    if (keep_history) history.push_back(record);
  endfunction

  // Tell whether the model has it
  function bit model_ready(record_t record);
    if (bbp_model_waiting(model) == 0) return 1'b1;
    return bbp_model_ready(
        model, int'(record.beats[0][7:0]), int'(record.channel), longint'(record.time_stamp)
    ) == 1;
  endfunction

  // Check held records
  function void release_deferred();
    while (deferred.size() > 0 && model_ready(deferred[0])) judge(deferred.pop_front());
  endfunction

  // Fail on held records
  function void finish_deferred();
    release_deferred();
    tb_log::check(deferred.size() == 0, $sformatf(
                  "%0d measurement records still wait for a command choice or an update report",
                  deferred.size()
                  ));
    while (deferred.size() > 0) judge(deferred.pop_front());

    // Check served stops arrived
    for (int channel = 0; channel < MAX_CHANNELS; channel++) begin
      longint block = bbp_model_status(model, channel, "stop_unseen");
      tb_log::check(block < 0, $sformatf(
                    "channel %0d: stop served for block %0d never showed on the round interface",
                    channel,
                    block
                    ));
    end
  endfunction

  // Unpack a result record
  static function acq_result_t decode_acq_result(beat_list_t beats, longint unsigned offset);
    acq_result_t result;
    logic [AXI_DATA_W-1:0] beat0 = beats[0];
    logic [AXI_DATA_W-1:0] beat1 = beats.size() > 1 ? beats[1] : '0;
    logic [AXI_DATA_W-1:0] beat2 = beats.size() > 2 ? beats[2] : '0;
    logic [AXI_DATA_W-1:0] beat3 = beats.size() > 3 ? beats[3] : '0;
    result.length = beats.size();
    result.offset = offset;
    result.slot = beat0[23:16];
    result.flags = beat0[31:24];
    result.code_phase = beat0[45:32];
    result.bin = int'(signed'(beat0[55:48]));
    result.exponent = beat0[63:56];
    result.snap_index = beat0[127:64];
    result.peak = beat1[31:0];
    result.previous = beat1[63:32];
    result.next = beat1[95:64];
    result.second = beat1[127:96];
    result.sum = beat2[47:0];
    result.second_phase = beat2[61:48];
    result.snap_phase = beat2[76:64];
    result.cycles = beat2[127:96];
    result.before_peak = beat3[31:0];
    result.after_peak = beat3[63:32];
    result.refined_phase = beat3[85:64];
    result.refined_doppler = int'(signed'(beat3[111:96]));
    result.peak_phase = beat3[125:112];
    return result;
  endfunction

  static function string acq_result_text(acq_result_t result);
    return $sformatf(
        "slot %0d flags 0x%02h phase %0d (peak %0d, refined %.3f) bin %0d (refined %.3f) exp %0d snap %0d/%0d peak %0d around %0d %0d prev %0d next %0d second %0d at %0d sum %0d cycles %0d",
        result.slot,
        result.flags,
        result.code_phase,
        result.peak_phase,
        real'(result.refined_phase) / 256.0,
        result.bin,
        real'(result.refined_doppler) / 256.0,
        result.exponent,
        result.snap_index,
        result.snap_phase,
        result.peak,
        result.before_peak,
        result.after_peak,
        result.previous,
        result.next,
        result.second,
        result.second_phase,
        result.sum,
        result.cycles
    );
  endfunction

  // Check new records
  function int unsigned consume(longint unsigned write_index);
    int unsigned count = 0;
    longint unsigned available = (write_index + size - read_index) % size;
    while (available > 0) begin
      longint unsigned used = check_record(read_index, available);
      read_index = (read_index + used) % size;
      available -= used;
      count++;
    end
    return count;
  endfunction

  // Records checked
  function int unsigned total();
    int unsigned sum = 0;
    for (int t = 1; t <= REC_TYPES; t++) sum += seen[t];
    return sum;
  endfunction

  function void clear_counts();
    for (int t = 0; t <= REC_TYPES; t++) begin
      seen[t] = 0;
      matched[t] = 0;
      skipped[t] = 0;
    end
    history.delete();
    acq_results.delete();
    acq_surfaces.delete();
    acq_surface_arrival.delete();
  endfunction

  function string summary();
    return $sformatf(
        "records seen %0d/%0d/%0d/%0d/%0d, matched %0d/%0d/%0d/%0d/%0d, skipped %0d/%0d/%0d",
        seen[1],
        seen[2],
        seen[3],
        seen[4],
        seen[5],
        matched[1],
        matched[2],
        matched[3],
        matched[4],
        matched[5],
        skipped[1],
        skipped[2],
        skipped[3]
    );
  endfunction
endclass
