// Time base, measurement latch and PPS

module bbp_meas
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned PROD_INDEX = 1,
    parameter int unsigned NUM_PROD   = 3
) (
    input logic clk,
    input logic rst_n,

    bbp_regbus_if.unit     regs,
    bbp_fe_if.sink         fe_in,
    bbp_latch_if.meas      latch,
    bbp_lockq_if.meas      query,
    bbp_record_if.producer records,

    output logic pps_out,
    input  logic time_mark_in,
    output logic irq_meas_set,
    output logic irq_pps,
    output logic irq_time_mark
);

  localparam int unsigned BLOCK_W = TIME_W - BLOCK_POS_W;
  localparam int unsigned PHASE_W = 4;
  localparam int unsigned FINE_MAX = CYCLES_PER_SAMPLE - 1;

  // Status bits
  localparam int unsigned ST_DISC = 0;
  localparam int unsigned ST_LATE = 1;
  localparam int unsigned ST_PPS_LATE = 2;
  localparam int unsigned ST_MARK_VALID = 3;
  localparam int unsigned ST_MARK_MISSED = 4;
  localparam int unsigned ST_BITS = 5;

  // Time base
  logic [     TIME_W-1:0] time_q;
  logic [     TIME_W-1:0] time_next;
  logic [    BLOCK_W-1:0] block_q;
  logic [BLOCK_POS_W-1:0] position_q;
  logic [           31:0] time_high_q;
  logic [    PHASE_W-1:0] phase_q;

  // Registers
  logic                   ack_q;
  logic                   err_q;
  logic [ REG_DATA_W-1:0] rdata_q;
  logic [           11:0] offset;
  logic [ REG_DATA_W-1:0] strb_mask;
  logic [ REG_DATA_W-1:0] current;
  logic [ REG_DATA_W-1:0] merged;
  logic                   reg_err;
  logic                   read_only;
  logic                   locked;
  logic                   unmapped;
  logic                   reg_write;
  logic                   reg_read;
  logic [    ST_BITS-1:0] status_q;
  logic [    ST_BITS-1:0] status_set;
  logic [    ST_BITS-1:0] status_clear;
  logic                   meas_enable_q;
  logic [           15:0] period_ms_q;
  logic [BLOCK_POS_W-1:0] offset_sample_q;
  logic [           15:0] offset_blocks_q;
  logic [           31:0] sets_q;
  logic [           31:0] late_arms_q;

  // Set assembly
  logic                   set_busy;
  logic                   set_armed;
  logic                   late_event;
  logic                   set_done;
  logic [     TIME_W-1:0] latch_time;

  // PPS
  logic                   pps_enable_q;
  logic                   pps_enable_d_q;
  logic [            3:0] fine_q;
  logic [     TIME_W-1:0] pps_start_q;
  logic [           31:0] pps_period_q;
  logic [           31:0] pps_width_q;
  logic                   pps_run_q;
  logic [     TIME_W-1:0] next_rise_q;
  logic [     TIME_W-1:0] next_fall_q;
  logic                   fall_armed_q;
  logic                   rise_pending_q;
  logic                   fall_pending_q;
  logic [            3:0] rise_count_q;
  logic [            3:0] fall_count_q;
  logic                   pps_q;
  logic                   irq_pps_q;
  logic                   pps_first;
  logic                   pps_run;
  logic [     TIME_W-1:0] rise_target;
  logic                   rise_match;
  logic                   fall_match;
  logic                   pps_late;

  // Time mark
  logic                   mark_sync;
  logic                   mark_prev_q;
  logic                   mark_edge;
  logic [     TIME_W-1:0] mark_q;
  logic [    PHASE_W-1:0] mark_phase_q;
  logic                   irq_mark_q;

  // Count samples
  assign time_next = time_q + TIME_W'(fe_in.valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_q     <= '0;
      block_q    <= '0;
      position_q <= '0;
      phase_q    <= '0;
    end else begin
      time_q <= time_next;
      if (fe_in.valid) begin
        phase_q <= PHASE_W'(1);
        if (position_q == BLOCK_POS_W'(BLOCK_SAMPLES - 1)) begin
          position_q <= '0;
          block_q    <= block_q + BLOCK_W'(1);
        end else begin
          position_q <= position_q + BLOCK_POS_W'(1);
        end
      end else if (phase_q != PHASE_W'(CYCLES_PER_SAMPLE - 1)) begin
        phase_q <= phase_q + PHASE_W'(1);
      end
    end
  end

  // Decode register accesses
  assign offset = regs.addr[11:0];
  assign strb_mask = {
    {8{regs.wstrb[3]}}, {8{regs.wstrb[2]}}, {8{regs.wstrb[1]}}, {8{regs.wstrb[0]}}
  };
  assign merged = (current & ~strb_mask) | (regs.wdata & strb_mask);

  always_comb begin
    current = '0;
    locked = 1'b0;
    read_only = 1'b0;
    unmapped = 1'b0;
    case (offset)
      12'h000: begin
        current   = time_q[31:0];
        read_only = 1'b1;
      end
      12'h004: begin
        current   = time_high_q;
        read_only = 1'b1;
      end
      12'h008: current = {22'd0, set_busy, set_armed, 3'd0, status_q};
      12'h010: current = {31'd0, meas_enable_q};
      12'h014: begin
        current = {16'd0, period_ms_q};
        locked  = 1'b1;
      end
      12'h018: begin
        current = {offset_blocks_q, 4'd0, offset_sample_q};
        locked  = 1'b1;
      end
      12'h01C: begin
        current   = latch_time[31:0];
        read_only = 1'b1;
      end
      12'h020: begin
        current   = latch_time[63:32];
        read_only = 1'b1;
      end
      12'h024: begin
        current   = sets_q;
        read_only = 1'b1;
      end
      12'h028: begin
        current   = late_arms_q;
        read_only = 1'b1;
      end
      12'h030: begin
        current = {20'd0, fine_q, 7'd0, pps_enable_q};
      end
      12'h034: current = pps_start_q[31:0];
      12'h038: current = pps_start_q[63:32];
      12'h03C: current = pps_period_q;
      12'h040: current = pps_width_q;
      12'h050: begin
        current   = mark_q[31:0];
        read_only = 1'b1;
      end
      12'h054: begin
        current   = mark_q[63:32];
        read_only = 1'b1;
      end
      12'h058: begin
        current   = 32'(mark_phase_q);
        read_only = 1'b1;
      end
      default: unmapped = 1'b1;
    endcase
  end

  assign reg_err = unmapped ||
                   (regs.addr[REG_ADDR_W-1:12] != REG_TIME_BASE[REG_ADDR_W-1:12]) ||
                   (regs.we && read_only) ||
                   (regs.we && locked && (meas_enable_q || set_busy)) ||
                   (regs.we && (offset == 12'h018) && (merged[11:0] > 12'(BLOCK_SAMPLES - 1))) ||
                   (regs.we && (offset == 12'h030) && (merged[11:8] > 4'(FINE_MAX)));

  assign reg_write = regs.req && regs.we && !reg_err;
  assign reg_read = regs.req && !regs.we && !reg_err;

  // Answer one cycle after the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q   <= regs.req;
      err_q   <= regs.req && reg_err;
      rdata_q <= reg_read ? current : '0;
    end
  end

  assign regs.ack   = ack_q;
  assign regs.err   = err_q;
  assign regs.rdata = rdata_q;

  // Write control registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_high_q     <= '0;
      meas_enable_q   <= 1'b0;
      period_ms_q     <= 16'd1;
      offset_sample_q <= '0;
      offset_blocks_q <= '0;
      pps_enable_q    <= 1'b0;
      fine_q          <= '0;
      pps_start_q     <= '0;
      // Default to one pulse per second, 100 ms wide
      pps_period_q    <= 32'd40_920_000;
      pps_width_q     <= 32'd4_092_000;
    end else begin
      if (reg_read && (offset == 12'h000)) begin
        time_high_q <= time_q[63:32];
      end
      if (reg_write) begin
        case (offset)
          12'h010: meas_enable_q <= merged[0];
          12'h014: period_ms_q <= merged[15:0];
          12'h018: begin
            offset_sample_q <= merged[BLOCK_POS_W-1:0];
            offset_blocks_q <= merged[31:16];
          end
          12'h030: begin
            pps_enable_q <= merged[0];
            fine_q       <= merged[11:8];
          end
          12'h034: pps_start_q[31:0] <= merged;
          12'h038: pps_start_q[63:32] <= merged;
          12'h03C: pps_period_q <= merged;
          12'h040: pps_width_q <= merged;
          default: ;
        endcase
      end
    end
  end

  // Keep sticky status
  always_comb begin
    status_set = '0;
    status_set[ST_DISC] = fe_in.discontinuity;
    status_set[ST_LATE] = late_event;
    status_set[ST_PPS_LATE] = pps_late;
    status_set[ST_MARK_VALID] = mark_edge && !status_q[ST_MARK_VALID];
    status_set[ST_MARK_MISSED] = mark_edge && status_q[ST_MARK_VALID];
    status_clear = (reg_write && (offset == 12'h008)) ? regs.wdata[ST_BITS-1:0] &
        strb_mask[ST_BITS-1:0] : '0;
  end

  // Update the status and the set counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q    <= '0;
      sets_q      <= '0;
      late_arms_q <= '0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_set;
      if (set_done) begin
        sets_q <= sets_q + 32'd1;
      end
      if (late_event) begin
        late_arms_q <= late_arms_q + 32'd1;
      end
    end
  end

  // Latch and assemble measurement sets
  bbp_meas_set #(
      .NUM_SLICES(NUM_SLICES),
      .PROD_INDEX(PROD_INDEX),
      .NUM_PROD  (NUM_PROD)
  ) u_set (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (meas_enable_q),
      .period_ms    (period_ms_q),
      .offset_sample(offset_sample_q),
      .offset_blocks(offset_blocks_q),
      .block_now    (block_q),
      .time_base    (time_q),
      .sample_valid (fe_in.valid),
      .disc_event   (fe_in.discontinuity),
      .busy         (set_busy),
      .armed        (set_armed),
      .late_event   (late_event),
      .set_done     (set_done),
      .latch_time   (latch_time),
      .latch        (latch),
      .query        (query),
      .records      (records)
  );

  assign irq_meas_set = set_done;

  // Schedule PPS edges
  assign pps_first = pps_enable_q && !pps_enable_d_q;
  assign pps_run = pps_first ? (pps_start_q >= time_q) : pps_run_q;
  assign pps_late = pps_first && (pps_start_q < time_q);
  assign rise_target = pps_first ? pps_start_q : next_rise_q;
  assign rise_match = pps_enable_q && pps_run && fe_in.valid && (time_q == rise_target);
  assign fall_match = pps_enable_q && fall_armed_q && fe_in.valid && (time_q == next_fall_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pps_enable_d_q <= 1'b0;
      pps_run_q      <= 1'b0;
      next_rise_q    <= '0;
      next_fall_q    <= '0;
      fall_armed_q   <= 1'b0;
      rise_pending_q <= 1'b0;
      fall_pending_q <= 1'b0;
      rise_count_q   <= '0;
      fall_count_q   <= '0;
      pps_q          <= 1'b0;
      irq_pps_q      <= 1'b0;
    end else if (!pps_enable_q) begin
      pps_enable_d_q <= 1'b0;
      pps_run_q      <= 1'b0;
      fall_armed_q   <= 1'b0;
      rise_pending_q <= 1'b0;
      fall_pending_q <= 1'b0;
      pps_q          <= 1'b0;
      irq_pps_q      <= 1'b0;
    end else begin
      pps_enable_d_q <= 1'b1;
      pps_run_q      <= pps_run;
      irq_pps_q      <= 1'b0;

      if (rise_match) begin
        next_rise_q  <= rise_target + TIME_W'(pps_period_q);
        next_fall_q  <= rise_target + TIME_W'(pps_width_q);
        fall_armed_q <= 1'b1;
        if (fine_q == '0) begin
          pps_q     <= 1'b1;
          irq_pps_q <= 1'b1;
        end else begin
          rise_pending_q <= 1'b1;
          rise_count_q   <= fine_q - 4'd1;
        end
      end else if (pps_first) begin
        next_rise_q <= pps_start_q;
      end

      if (rise_pending_q) begin
        if (rise_count_q == '0) begin
          rise_pending_q <= 1'b0;
          pps_q          <= 1'b1;
          irq_pps_q      <= 1'b1;
        end else begin
          rise_count_q <= rise_count_q - 4'd1;
        end
      end

      if (fall_match) begin
        fall_armed_q <= 1'b0;
        if (fine_q == '0) begin
          pps_q <= 1'b0;
        end else begin
          fall_pending_q <= 1'b1;
          fall_count_q   <= fine_q - 4'd1;
        end
      end

      if (fall_pending_q) begin
        if (fall_count_q == '0) begin
          fall_pending_q <= 1'b0;
          pps_q          <= 1'b0;
        end else begin
          fall_count_q <= fall_count_q - 4'd1;
        end
      end
    end
  end

  assign pps_out = pps_q;
  assign irq_pps = irq_pps_q;

  // Capture time marks
  bbp_sync #(
      .WIDTH(1)
  ) u_mark_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (time_mark_in),
      .q    (mark_sync)
  );

  assign mark_edge = mark_sync && !mark_prev_q;

  // Time-stamp the first mark after each status clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_prev_q  <= 1'b0;
      mark_q       <= '0;
      mark_phase_q <= '0;
      irq_mark_q   <= 1'b0;
    end else begin
      mark_prev_q <= mark_sync;
      irq_mark_q  <= mark_edge && !status_q[ST_MARK_VALID];
      if (mark_edge && !status_q[ST_MARK_VALID]) begin
        mark_q       <= time_next;
        mark_phase_q <= fe_in.valid ? '0 : phase_q;
      end
    end
  end

  assign irq_time_mark = irq_mark_q;

endmodule
