// Slice dump buffer and snapshot register

module bbp_slice_output
  import bbp_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [     CHAN_W-1:0] channel,
    input  logic        [      GEN_W-1:0] gen,
    input  logic        [     TIME_W-1:0] block_base,
    input  logic                          runs,
    input  logic                          close,
    input  logic                          coast_boundary,
    input  logic        [      SEQ_W-1:0] rep_seq,
    input  logic        [    EPOCH_W-1:0] rep_epoch,
    input  logic        [      OVL_W-1:0] rep_ovl,
    input  dump_flags_t                   close_flags,
    input  logic                          take_sample,
    input  logic        [BLOCK_POS_W-1:0] sample_pos,
    input  logic                          latch_hit,
    input  logic        [BLOCK_POS_W-1:0] latch_pos,
    input  logic                          code_taken,
    input  logic        [     CHIP_W-1:0] code_chip,
    input  logic        [CODE_FRAC_W-1:0] code_frac,
    input  logic        [      OVL_W-1:0] code_ovl,
    input  logic        [    EPOCH_W-1:0] code_epoch,
    input  logic                          corr_dump_valid,
    input  corr_sum_t   [   NUM_CORR-1:0] corr_dump_sums,
    input  dump_flags_t                   corr_dump_flags,
    input  logic        [BLOCK_POS_W-1:0] corr_dump_pos,
    input  logic                          corr_snap_valid,
    input  logic        [ CARR_INT_W-1:0] corr_snap_cycles,
    input  logic        [CARR_FRAC_W-1:0] corr_snap_frac,
    input  logic signed [      FCW_W-1:0] corr_snap_fcw,
    input  logic                          corr_snap_disc,
    output logic                          dump_valid,
    output dump_t                         dump_data,
    input  logic                          dump_ready,
    output logic                          snap_valid,
    output snapshot_t                     snap_data,
    input  logic                          snap_ready
);

  localparam int unsigned DUMP_DEPTH = 2;
  localparam int unsigned DROP_W = 16;

  // Dump buffer
  logic                               dump_push;
  logic                               dump_accept;
  logic                               dump_pop;
  dump_t                              dump_entry;
  dump_t                              dump_buffer  [DUMP_DEPTH];
  logic      [$clog2(DUMP_DEPTH)-1:0] dump_wr_ptr;
  logic      [$clog2(DUMP_DEPTH)-1:0] dump_rd_ptr;
  logic      [  $clog2(DUMP_DEPTH):0] dump_count;
  logic      [            DROP_W-1:0] dump_drops;

  // Snapshot register
  logic                               snap_push;
  snapshot_t                          snap_entry;
  logic                               snap_valid_q;
  snapshot_t                          snap_q;
  logic      [            DROP_W-1:0] snap_drops;

  // Form dumps from the correlators or from a coast
  always_comb begin
    dump_push = 1'b0;
    dump_entry.channel = channel;
    dump_entry.gen = gen;
    dump_entry.seq = rep_seq;
    dump_entry.epoch = rep_epoch;
    dump_entry.ovl_index = rep_ovl;
    dump_entry.boundary_time = block_base + TIME_W'(corr_dump_pos);
    dump_entry.flags = corr_dump_flags;
    dump_entry.sums = corr_dump_sums;
    if (corr_dump_valid) begin
      dump_push = 1'b1;
    end else if (close && runs && coast_boundary) begin
      dump_push = 1'b1;
      dump_entry.boundary_time = block_base;
      dump_entry.flags = close_flags;
      dump_entry.flags.overrun = 1'b1;
      dump_entry.sums = '0;
    end
  end

  // Keep the two-entry dump buffer
  assign dump_pop = dump_count != '0 && dump_ready;
  assign dump_accept = dump_push && (dump_count != ($clog2(
      DUMP_DEPTH
  ) + 1)'(DUMP_DEPTH) || dump_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dump_wr_ptr <= '0;
      dump_rd_ptr <= '0;
      dump_count  <= '0;
      dump_drops  <= '0;
    end else begin
      if (dump_push && !dump_accept) begin
        dump_drops <= dump_drops + 1'b1;
      end
      if (dump_accept) begin
        dump_wr_ptr <= dump_wr_ptr + 1'b1;
      end
      if (dump_pop) begin
        dump_rd_ptr <= dump_rd_ptr + 1'b1;
      end
      dump_count <= dump_count + dump_accept - dump_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (dump_accept) begin
      dump_buffer[dump_wr_ptr] <= dump_entry;
    end
  end

  assign dump_valid = dump_count != '0;
  assign dump_data  = dump_buffer[dump_rd_ptr];

  // Form snapshots
  always_comb begin
    snap_push = 1'b0;
    snap_entry = '0;
    snap_entry.channel = channel;
    if (corr_snap_valid) begin
      snap_push = 1'b1;
      snap_entry.gen = gen;
      snap_entry.active = 1'b1;
      if (code_taken) begin
        snap_entry.discontinuity = corr_snap_disc;
        snap_entry.carr_cycles = corr_snap_cycles;
        snap_entry.carr_frac = corr_snap_frac;
        snap_entry.carr_fcw = corr_snap_fcw;
        snap_entry.code_chip = code_chip;
        snap_entry.code_frac = code_frac;
        snap_entry.ovl_index = code_ovl;
        snap_entry.epoch = code_epoch;
      end else begin
        snap_entry.overrun = 1'b1;
      end
    end else if (close && latch_hit) begin
      snap_push = 1'b1;
      if (runs) begin
        snap_entry.gen = gen;
        snap_entry.active = 1'b1;
        snap_entry.overrun = 1'b1;
      end
    end else if (take_sample && !runs && latch_hit && sample_pos == latch_pos) begin
      snap_push = 1'b1;
    end
  end

  // Hold one snapshot until it is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_valid_q <= 1'b0;
      snap_drops   <= '0;
    end else begin
      if (snap_push) begin
        if (snap_valid_q && !snap_ready) begin
          snap_drops <= snap_drops + 1'b1;
        end else begin
          snap_valid_q <= 1'b1;
        end
      end else if (snap_ready) begin
        snap_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (snap_push && (!snap_valid_q || snap_ready)) begin
      snap_q <= snap_entry;
    end
  end

  assign snap_valid = snap_valid_q;
  assign snap_data  = snap_q;

endmodule
