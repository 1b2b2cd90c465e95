// Acquisition registers

module bbp_acq_regs
  import bbp_pkg::*;
#(
    parameter  int unsigned NUM_BANDS = 3,
    localparam int unsigned POS_W     = 14,
    localparam int unsigned VALUE_W   = 32,
    localparam int unsigned SUM_W     = 48
) (
    input  logic                            clk,
    input  logic                            rst_n,
           bbp_regbus_if.unit               regs,
    output logic              [ BAND_W-1:0] band,
    output logic              [        3:0] requant_shift,
    output logic              [       31:0] center_fcw,
    output logic                            capture_cmd,
    output logic                            search_push,
    output logic              [       23:0] search_word,
    input  logic                            queue_full,
    input  logic              [        2:0] queue_level,
    input  logic                            capturing,
    input  logic                            snapshot_held,
    input  logic                            searching,
    input  logic                            fe_valid,
    input  logic                            fe_discontinuity,
    input  logic                            started,
    input  logic              [ TIME_W-1:0] start_index,
    input  logic              [       12:0] start_phase,
    output logic              [ TIME_W-1:0] snap_index,
    output logic              [       12:0] snap_phase,
    output logic                            discontinuity_seen,
    input  logic                            result_taken,
    input  logic                            done_pulse,
    input  logic              [ SLOT_W-1:0] slot,
    input  logic signed       [        7:0] result_bin,
    input  logic              [  POS_W-1:0] result_phase,
    input  logic              [VALUE_W-1:0] result_peak,
    input  logic              [VALUE_W-1:0] result_previous,
    input  logic              [VALUE_W-1:0] result_next,
    input  logic              [VALUE_W-1:0] result_second,
    input  logic              [  POS_W-1:0] result_second_phase,
    input  logic              [  SUM_W-1:0] result_sum,
    input  logic              [        7:0] result_exponent,
    input  logic              [       31:0] result_cycles,
    input  logic              [  POS_W+7:0] result_refined_phase,
    input  logic signed       [       15:0] result_refined_doppler,
    input  logic                            saturated,
    output logic                            irq_acq_done
);

  localparam int unsigned MAX_BINS = 81;
  localparam logic [3:0] REQUANT_RESET = 4'd6;

  // Register offsets
  localparam logic [11:0] OFS_CONTROL = 12'h000;
  localparam logic [11:0] OFS_STATUS = 12'h004;
  localparam logic [11:0] OFS_CONFIG = 12'h008;
  localparam logic [11:0] OFS_CENTER = 12'h00C;
  localparam logic [11:0] OFS_SEARCH = 12'h010;
  localparam logic [11:0] OFS_SNAP_INDEX_LO = 12'h014;
  localparam logic [11:0] OFS_SNAP_INDEX_HI = 12'h018;
  localparam logic [11:0] OFS_SNAP_PHASE = 12'h01C;
  localparam logic [11:0] OFS_RESULT_POSITION = 12'h020;
  localparam logic [11:0] OFS_RESULT_PEAK = 12'h024;
  localparam logic [11:0] OFS_RESULT_PREVIOUS = 12'h028;
  localparam logic [11:0] OFS_RESULT_NEXT = 12'h02C;
  localparam logic [11:0] OFS_RESULT_SECOND = 12'h030;
  localparam logic [11:0] OFS_RESULT_SECOND_PHASE = 12'h034;
  localparam logic [11:0] OFS_RESULT_SUM_LO = 12'h038;
  localparam logic [11:0] OFS_RESULT_SUM_HI = 12'h03C;
  localparam logic [11:0] OFS_RESULT_CYCLES = 12'h040;
  localparam logic [11:0] OFS_RESULT_REFINED_PHASE = 12'h044;
  localparam logic [11:0] OFS_RESULT_REFINED_DOPPLER = 12'h048;

  logic [11:0] offset;
  logic [15:0] search_total;
  logic [REG_DATA_W-1:0] last_position;
  logic [VALUE_W-1:0] last_peak;
  logic [VALUE_W-1:0] last_previous;
  logic [VALUE_W-1:0] last_next;
  logic [VALUE_W-1:0] last_second;
  logic [REG_DATA_W-1:0] last_second_phase;
  logic [SUM_W-1:0] last_sum;
  logic [31:0] last_cycles;
  logic [POS_W+7:0] last_refined_phase;
  logic [15:0] last_refined_doppler;
  logic last_saturated;

  // Decode register accesses
  assign offset = regs.addr[11:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack <= 1'b0;
      regs.err <= 1'b0;
      regs.rdata <= '0;
      capture_cmd <= 1'b0;
      search_push <= 1'b0;
      search_word <= '0;
      band <= '0;
      requant_shift <= REQUANT_RESET;
      center_fcw <= '0;
    end else begin
      regs.ack <= regs.req;
      regs.err <= 1'b0;
      regs.rdata <= '0;
      capture_cmd <= 1'b0;
      search_push <= 1'b0;
      if (regs.req && regs.we) begin
        unique case (offset)
          OFS_CONTROL: begin
            if (regs.wdata[0]) begin
              if (capturing || searching) begin
                regs.err <= 1'b1;
              end else begin
                capture_cmd <= 1'b1;
              end
            end
          end
          OFS_CONFIG: begin
            if (regs.wstrb[0] && (32'(regs.wdata[BAND_W-1:0]) >= NUM_BANDS)) begin
              regs.err <= 1'b1;
            end else if (regs.wstrb[0]) begin
              band <= regs.wdata[BAND_W-1:0];
              requant_shift <= regs.wdata[7:4];
            end
          end
          OFS_CENTER: begin
            for (int i = 0; i < 4; i++) begin
              if (regs.wstrb[i]) center_fcw[i*8+:8] <= regs.wdata[i*8+:8];
            end
          end
          OFS_SEARCH: begin
            if (queue_full || (regs.wdata[22:16] == '0) || (regs.wdata[22:16] > 7'(MAX_BINS))) begin
              regs.err <= 1'b1;
            end else begin
              search_push <= 1'b1;
              search_word <= regs.wdata[23:0];
            end
          end
          default: regs.err <= 1'b1;
        endcase
      end else if (regs.req) begin
        unique case (offset)
          OFS_CONTROL: regs.rdata <= '0;
          OFS_STATUS: begin
            regs.rdata <= {
              search_total,
              7'd0,
              last_saturated,
              discontinuity_seen,
              queue_level,
              queue_full,
              searching,
              snapshot_held,
              capturing
            };
          end
          OFS_CONFIG: regs.rdata <= {24'd0, requant_shift, 2'd0, band};
          OFS_CENTER: regs.rdata <= center_fcw;
          OFS_SNAP_INDEX_LO: regs.rdata <= snap_index[31:0];
          OFS_SNAP_INDEX_HI: regs.rdata <= snap_index[63:32];
          OFS_SNAP_PHASE: regs.rdata <= {19'd0, snap_phase};
          OFS_RESULT_POSITION: regs.rdata <= last_position;
          OFS_RESULT_PEAK: regs.rdata <= last_peak;
          OFS_RESULT_PREVIOUS: regs.rdata <= last_previous;
          OFS_RESULT_NEXT: regs.rdata <= last_next;
          OFS_RESULT_SECOND: regs.rdata <= last_second;
          OFS_RESULT_SECOND_PHASE: regs.rdata <= last_second_phase;
          OFS_RESULT_SUM_LO: regs.rdata <= last_sum[31:0];
          OFS_RESULT_SUM_HI: regs.rdata <= {16'd0, last_sum[47:32]};
          OFS_RESULT_CYCLES: regs.rdata <= last_cycles;
          OFS_RESULT_REFINED_PHASE: regs.rdata <= 32'(last_refined_phase);
          OFS_RESULT_REFINED_DOPPLER: regs.rdata <= {16'd0, last_refined_doppler};
          default: regs.err <= 1'b1;
        endcase
      end
    end
  end

  // Note the snapshot start and any input discontinuity
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_index <= '0;
      snap_phase <= '0;
      discontinuity_seen <= 1'b0;
    end else begin
      if (started) begin
        snap_index <= start_index;
        snap_phase <= start_phase;
      end
      if (capture_cmd) begin
        discontinuity_seen <= 1'b0;
      end else if (capturing && fe_valid && fe_discontinuity) begin
        discontinuity_seen <= 1'b1;
      end
    end
  end

  // Keep the last result for the registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_total <= '0;
      last_position <= '0;
      last_peak <= '0;
      last_previous <= '0;
      last_next <= '0;
      last_second <= '0;
      last_second_phase <= '0;
      last_sum <= '0;
      last_cycles <= '0;
      last_refined_phase <= '0;
      last_refined_doppler <= '0;
      last_saturated <= 1'b0;
      irq_acq_done <= 1'b0;
    end else begin
      irq_acq_done <= done_pulse;
      if (result_taken) begin
        search_total <= search_total + 1'b1;
        last_position <= {2'b00, slot, result_bin, 2'b00, result_phase};
        last_peak <= result_peak;
        last_previous <= result_previous;
        last_next <= result_next;
        last_second <= result_second;
        last_second_phase <= {8'd0, result_exponent, 2'b00, result_second_phase};
        last_sum <= result_sum;
        last_cycles <= result_cycles;
        last_refined_phase <= result_refined_phase;
        last_refined_doppler <= result_refined_doppler;
        last_saturated <= saturated;
      end
    end
  end

endmodule
