// Noncoherent accumulator and surface statistics

module bbp_acq_accum #(
    parameter int unsigned PATHS = 2,
    parameter int unsigned DATA_W = 18,
    localparam int unsigned POS_W = 14,
    localparam int unsigned VALUE_W = 32,
    localparam int unsigned SUM_W = 48,
    localparam int unsigned WORD_W = 256,
    localparam int unsigned WORD_ADDR_W = 10
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      enable,
    input  logic                                      clear,
    input  logic                                      in_valid,
    input  logic                                      in_first,
    input  logic                                      in_last,
    input  logic        [      POS_W-1:0]             in_position,
    input  logic signed [      PATHS-1:0][DATA_W-1:0] in_re,
    input  logic signed [      PATHS-1:0][DATA_W-1:0] in_im,
    input  logic        [      POS_W-1:0]             probe_phase,
    input  logic                                      read_req,
    input  logic                                      read_bank,
    input  logic        [WORD_ADDR_W-1:0]             read_word,
    output logic        [     WORD_W-1:0]             read_data,
    output logic                                      frame_done,
    output logic        [    VALUE_W-1:0]             frame_probe,
    output logic                                      bin_done,
    output logic        [    VALUE_W-1:0]             peak_value,
    output logic        [      POS_W-1:0]             peak_phase,
    output logic        [    VALUE_W-1:0]             probe_value,
    output logic        [    VALUE_W-1:0]             before_value,
    output logic        [    VALUE_W-1:0]             after_value,
    output logic        [    VALUE_W-1:0]             second_value,
    output logic        [      POS_W-1:0]             second_phase,
    output logic        [      SUM_W-1:0]             surface_sum,
    output logic                                      saturated
);

  localparam int unsigned SQUARE_W = 2 * DATA_W;
  localparam int unsigned ENTRIES = 8;
  localparam int unsigned ENTRY_W = 3;
  localparam int unsigned WORDS = 1 << WORD_ADDR_W;
  localparam int unsigned BANK_SLOT_W = POS_W - 1;
  localparam int unsigned CHIP_SAMPLES = 4;
  localparam int unsigned DONE_DELAY = 6;

  logic [PATHS-1:0][SQUARE_W-1:0] square_re;
  logic [PATHS-1:0][SQUARE_W-1:0] square_im;
  logic [PATHS-1:0][VALUE_W-1:0] power;
  logic [1:0][2:0] power_tag;
  logic [1:0][POS_W-1:0] power_position;
  logic [1:0] bank_valid;
  logic [1:0] bank_first;
  logic [1:0] bank_last;
  logic [1:0][BANK_SLOT_W-1:0] bank_slot;
  logic [1:0][VALUE_W-1:0] bank_value;
  logic [1:0] total_valid;
  logic [1:0] total_last;
  logic [1:0][BANK_SLOT_W-1:0] total_slot;
  logic [1:0][VALUE_W-1:0] total;
  logic [1:0] bank_saturated;

  logic [1:0] cand_valid;
  logic [1:0][POS_W-1:0] cand_phase;
  logic [1:0] cand_outside;
  logic pick_valid;
  logic [VALUE_W-1:0] pick_value;
  logic [POS_W-1:0] pick_phase;
  logic pick_second_valid;
  logic [VALUE_W-1:0] pick_second_value;
  logic [POS_W-1:0] pick_second_phase;
  logic [VALUE_W:0] pair_sum;
  logic pair_valid;
  logic peak_valid;
  logic second_valid;
  logic frame_end;
  logic [DONE_DELAY-1:0] done_line;
  logic [1:0][POS_W-1:0] power_phase;
  logic [1:0][WORD_W-1:0] bank_rdata;
  logic [1:0] port_read;
  logic [1:0] port_write;
  logic read_bank_q;

  function automatic logic [POS_W-1:0] reverse(input logic [POS_W-1:0] value);
    for (int i = 0; i < POS_W; i++) reverse[i] = value[POS_W-1-i];
  endfunction

  function automatic logic beats(input logic [VALUE_W-1:0] value_a, input logic [POS_W-1:0] phase_a,
                                 input logic [VALUE_W-1:0] value_b,
                                 input logic [POS_W-1:0] phase_b);
    return (value_a > value_b) || ((value_a == value_b) && (phase_a < phase_b));
  endfunction

  // Square the magnitude
  always_ff @(posedge clk) begin
    for (int p = 0; p < PATHS; p++) begin
      square_re[p] <= SQUARE_W'($signed(in_re[p]) * $signed(in_re[p]));
      square_im[p] <= SQUARE_W'($signed(in_im[p]) * $signed(in_im[p]));
    end
    power_position[0] <= in_position;
    power_position[1] <= power_position[0];
  end

  // Add the squares, saturating
  always_ff @(posedge clk) begin
    for (int p = 0; p < PATHS; p++) begin
      logic [SQUARE_W:0] both;
      both = {1'b0, square_re[p]} + {1'b0, square_im[p]};
      power[p] <= (|both[SQUARE_W:VALUE_W]) ? '1 : both[VALUE_W-1:0];
    end
  end

  // Delay the tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_tag <= '0;
    end else begin
      power_tag[0] <= {in_last, in_first, in_valid && enable};
      power_tag[1] <= power_tag[0];
    end
  end

  // Catch one frame's power at the probe phase
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      power_phase[b] =
          reverse((PATHS == 1) ? power_position[1] : {1'(b), power_position[1][POS_W-2:0]});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_done <= 1'b0;
    end else begin
      frame_done <= power_tag[1][0] && (power_position[1][POS_W-PATHS:0] == '1);
    end
    for (int b = 0; b < PATHS; b++) begin
      if (power_tag[1][0] && (power_phase[b] == probe_phase)) begin
        frame_probe <= power[b];
      end
    end
  end

  // Route paths to the two banks
  always_comb begin
    bank_valid = '0;
    for (int b = 0; b < 2; b++) begin
      bank_first[b] = power_tag[1][1];
      bank_last[b]  = power_tag[1][2];
      bank_slot[b]  = power_position[1][BANK_SLOT_W-1:0];
      bank_value[b] = power[(PATHS==1)?0 : b];
    end
    if (PATHS == 1) begin
      bank_valid[power_position[1][POS_W-1]] = power_tag[1][0];
    end else begin
      bank_valid = {2{power_tag[1][0]}};
    end
  end

  // Read each word when entry 0 arrives and write it three cycles after entry 7. The surface is
  // kept in FFT output order (slot t holds code phase n = bitrev(t)), so the eight entries of a
  // word arrive in consecutive cycles and the read and the write never meet on the one port.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic read_en;
    logic write_en;
    logic [WORD_W-1:0] rdata;
    logic [WORD_W-1:0] old_hold;
    logic [WORD_W-1:0] new_word;
    logic d1_valid;
    logic d1_first;
    logic d1_last;
    logic [BANK_SLOT_W-1:0] d1_slot;
    logic [VALUE_W-1:0] d1_value;
    logic [VALUE_W-1:0] old_value;
    logic d2_valid;
    logic d2_first;
    logic d2_last;
    logic [BANK_SLOT_W-1:0] d2_slot;
    logic [VALUE_W-1:0] d2_value;
    logic [VALUE_W-1:0] d2_old;
    logic [VALUE_W:0] sum;
    logic d3_write;
    logic [WORD_ADDR_W-1:0] d3_word;
    logic surface_read;

    // Read the word when its first entry arrives
    assign read_en = bank_valid[b] && (bank_slot[b][ENTRY_W-1:0] == '0);
    assign surface_read = read_req && (read_bank == 1'(b));

    bbp_acq_ram #(
        .DEPTH      (WORDS),
        .WIDTH      (WORD_W),
        .MACRO_DEPTH(256),
        .MACRO_WIDTH(256)
    ) u_ram (
        .clk  (clk),
        .en   (read_en || write_en || surface_read),
        .we   (write_en),
        .addr (write_en ? d3_word : surface_read ? read_word : bank_slot[b][BANK_SLOT_W-1:ENTRY_W]),
        .wdata(new_word),
        .rdata(rdata)
    );

    assign bank_rdata[b] = rdata;
    assign port_read[b]  = read_en || surface_read;
    assign port_write[b] = write_en;

    // Pipeline the entries
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        d1_valid <= 1'b0;
        d2_valid <= 1'b0;
        d3_write <= 1'b0;
        total_valid[b] <= 1'b0;
      end else begin
        d1_valid <= bank_valid[b];
        d2_valid <= d1_valid;
        d3_write <= d2_valid && (d2_slot[ENTRY_W-1:0] == 3'(ENTRIES - 1));
        total_valid[b] <= d2_valid;
      end
      d1_first <= bank_first[b];
      d1_last  <= bank_last[b];
      d1_slot  <= bank_slot[b];
      d1_value <= bank_value[b];
      d2_first <= d1_first;
      d2_last  <= d1_last;
      d2_slot  <= d1_slot;
      d2_value <= d1_value;
      d2_old   <= old_value;
      d3_word  <= d2_slot[BANK_SLOT_W-1:ENTRY_W];
    end

    assign write_en = d3_write;

    // Select the old entry, from the macro output for entry 0 and from the held word after it
    assign old_value = (d1_slot[ENTRY_W-1:0] == '0) ? rdata[0+:VALUE_W] :
        old_hold[d1_slot[ENTRY_W-1:0]*VALUE_W+:VALUE_W];

    always_ff @(posedge clk) begin
      if (d1_valid && (d1_slot[ENTRY_W-1:0] == '0)) begin
        old_hold <= rdata;
      end
    end

    // Add into the old entry, saturating
    assign sum = {1'b0, d2_old} + {1'b0, d2_value};

    always_ff @(posedge clk) begin
      if (d2_valid) begin
        if (d2_first) begin
          new_word[d2_slot[ENTRY_W-1:0]*VALUE_W+:VALUE_W] <= d2_value;
          total[b] <= d2_value;
        end else begin
          new_word[d2_slot[ENTRY_W-1:0]*VALUE_W+:VALUE_W] <= sum[VALUE_W] ? '1 : sum[VALUE_W-1:0];
          total[b] <= sum[VALUE_W] ? '1 : sum[VALUE_W-1:0];
        end
      end
      total_last[b] <= d2_last;
      total_slot[b] <= d2_slot;
    end

    // Note saturation
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        bank_saturated[b] <= 1'b0;
      end else if (d2_valid && !d2_first && sum[VALUE_W]) begin
        bank_saturated[b] <= 1'b1;
      end
    end
  end

  assign saturated = |bank_saturated;

  // Read out surface words while the scan holds
  always_ff @(posedge clk) begin
    if (read_req) read_bank_q <= read_bank;
  end

  assign read_data = bank_rdata[read_bank_q];

  // Compare the banks on the last block of a bin
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic [POS_W-1:0] distance;
      cand_valid[b] = total_valid[b] && total_last[b];
      cand_phase[b] = reverse({1'(b), total_slot[b]});
      distance = cand_phase[b] - probe_phase;
      cand_outside[b] = (distance > POS_W'(CHIP_SAMPLES)) &&
          (distance < POS_W'((1 << POS_W) - CHIP_SAMPLES));
    end
  end

  // Pick the larger bank, also outside the probe chip
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_second_valid <= 1'b0;
      pair_valid <= 1'b0;
    end else begin
      pick_valid <= |cand_valid;
      pick_second_valid <= |(cand_valid & cand_outside);
      pair_valid <= |cand_valid;
    end
    if (cand_valid[1] && (!cand_valid[0] || beats(
            total[1], cand_phase[1], total[0], cand_phase[0]
        ))) begin
      pick_value <= total[1];
      pick_phase <= cand_phase[1];
    end else begin
      pick_value <= total[0];
      pick_phase <= cand_phase[0];
    end
    if (cand_valid[1] && cand_outside[1] && (!(cand_valid[0] && cand_outside[0]) || beats(
            total[1], cand_phase[1], total[0], cand_phase[0]
        ))) begin
      pick_second_value <= total[1];
      pick_second_phase <= cand_phase[1];
    end else begin
      pick_second_value <= total[0];
      pick_second_phase <= cand_phase[0];
    end
    pair_sum <= (cand_valid[0] ? {1'b0, total[0]} : '0) + (cand_valid[1] ? {1'b0, total[1]} : '0);
  end

  // Keep the bin's peak, second peak, probe and sum
  always_ff @(posedge clk) begin
    if (!rst_n || bin_done) begin
      peak_valid   <= 1'b0;
      second_valid <= 1'b0;
      peak_value   <= '0;
      peak_phase   <= '0;
      second_value <= '0;
      second_phase <= '0;
      probe_value  <= '0;
      before_value <= '0;
      after_value  <= '0;
      surface_sum  <= '0;
    end else begin
      if (pick_valid && (!peak_valid || beats(
              pick_value, pick_phase, peak_value, peak_phase
          ))) begin
        peak_valid <= 1'b1;
        peak_value <= pick_value;
        peak_phase <= pick_phase;
      end
      if (pick_second_valid && (!second_valid || beats(
              pick_second_value, pick_second_phase, second_value, second_phase
          ))) begin
        second_valid <= 1'b1;
        second_value <= pick_second_value;
        second_phase <= pick_second_phase;
      end
      if (pair_valid) begin
        surface_sum <= surface_sum + SUM_W'(pair_sum);
      end
      for (int b = 0; b < 2; b++) begin
        if (cand_valid[b] && (cand_phase[b] == probe_phase)) begin
          probe_value <= total[b];
        end
        if (cand_valid[b] && (cand_phase[b] == probe_phase - 1'b1)) begin
          before_value <= total[b];
        end
        if (cand_valid[b] && (cand_phase[b] == probe_phase + 1'b1)) begin
          after_value <= total[b];
        end
      end
    end
  end

  // Signal the end of a bin once the statistics have settled
  assign frame_end = total_valid[1] && total_last[1] && (total_slot[1] == '1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_line <= '0;
    end else begin
      done_line <= {done_line[DONE_DELAY-2:0], frame_end};
    end
  end

  assign bin_done = done_line[DONE_DELAY-1];

endmodule
