// Loop command arguments and checks

module bbp_loop_command
  import bbp_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input loop_step_e step,

    // argument reads
    input logic                  arg_capture,
    input logic [           3:0] arg_capture_index,
    input logic [REG_DATA_W-1:0] arg_rdata,

    // start checks
    input logic                   block_valid,
    input logic [BLOCK_NUM_W-1:0] block_plus_two,

    // epoch of the dump being served
    input logic [EPOCH_W-1:0] dump_epoch,

    // arguments
    output loop_args_t args,

    // outcomes
    output logic             start_refused,
    output logic             index_refused,
    output logic             index_wait,
    output logic [OVL_W-1:0] index_value
);

  localparam int unsigned REM_W = OVL_LEN_W;
  localparam int unsigned DISTANCE_W = 8;
  localparam int unsigned DIV_COUNT_W = 4;

  logic        [      EPOCH_W-1:0] arg_epoch;
  logic        [    OVL_LEN_W-1:0] arg_ovl_len;
  logic        [INT_PERIODS_W-1:0] arg_periods;
  logic        [  BLOCK_NUM_W-1:0] start_margin;
  logic        [INT_PERIODS_W-1:0] periods;
  logic        [      EPOCH_W-1:0] landing;
  logic        [      EPOCH_W-1:0] distance;
  logic                            div_done;
  // Leave the quotient open, because the overlay reduction needs only the remainder.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [   DISTANCE_W-1:0] div_quotient;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [        REM_W-1:0] div_remainder;
  logic signed [          REM_W:0] index_raw;
  logic                            refuse;

  // Capture arguments
  always_ff @(posedge clk) begin
    if (arg_capture) begin
      unique case (arg_capture_index)
        4'd0: args.start_block <= arg_rdata;
        4'd1: begin
          args.chip <= arg_rdata[CHIP_W-1:0];
          args.ovl  <= arg_rdata[16+:OVL_W];
        end
        4'd2: args.frac[31:0] <= arg_rdata;
        4'd3: args.frac[CODE_FRAC_W-1:32] <= arg_rdata[CODE_FRAC_W-33:0];
        4'd4: args.fcw[31:0] <= arg_rdata;
        4'd5: args.fcw[FCW_W-1:32] <= arg_rdata[FCW_W-33:0];
        4'd6: begin
          args.div <= arg_rdata[CODE_DIV_W-1:0];
          args.band <= arg_rdata[16+:BAND_W];
          args.profile <= arg_rdata[24+:LOOP_PROFILE_W];
        end
        4'd7: arg_epoch <= arg_rdata;
        4'd8: begin
          arg_ovl_len <= arg_rdata[OVL_LEN_W-1:0];
          arg_periods <= arg_rdata[16+:INT_PERIODS_W];
        end
        default: ;
      endcase
    end
  end

  // Check the start
  assign start_margin = args.start_block - block_plus_two;
  assign start_refused = (args.div == '0) || (args.band == 2'd3) ||
      (block_valid && start_margin[BLOCK_NUM_W-1]);

  // Place the named epoch against the landing boundary
  assign periods = (arg_periods == '0) ? INT_PERIODS_W'(1) : arg_periods;

  assign refuse = (arg_ovl_len == '0) || ({1'b0, args.ovl} >= arg_ovl_len) ||
      (distance[EPOCH_W-1:16] != '0);

  always_ff @(posedge clk) begin
    unique case (step)
      E_FILTER0: landing <= dump_epoch + EPOCH_W'(periods);
      E_FILTER1: distance <= arg_epoch - landing;
      E_FILTER2: begin
        index_refused <= refuse;
        index_wait <= !refuse && (distance[15:0] >= 16'(periods));
      end
      default:   ;
    endcase
  end

  // Reduce the distance modulo the overlay length
  bbp_loop_div #(
      .DIVIDEND_W(DISTANCE_W),
      .DIVISOR_W (REM_W),
      .COUNT_W   (DIV_COUNT_W)
  ) u_index_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (step == E_FILTER2),
      .remainder_init('0),
      .dividend      (distance[DISTANCE_W-1:0]),
      .divisor       (arg_ovl_len),
      .count         (DIV_COUNT_W'(DISTANCE_W)),
      .done          (div_done),
      .quotient      (div_quotient),
      .remainder     (div_remainder)
  );

  // Step the index back by the remainder
  assign index_raw = $signed({2'b00, args.ovl}) - $signed({1'b0, div_remainder});

  always_ff @(posedge clk) begin
    if (div_done) begin
      index_value <= index_raw < 0 ? OVL_W'(index_raw + $signed({1'b0, arg_ovl_len})) :
          OVL_W'(index_raw);
    end
  end

endmodule
