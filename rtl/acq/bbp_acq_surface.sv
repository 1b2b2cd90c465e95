// Acquisition surface records

module bbp_acq_surface
  import bbp_pkg::*;
#(
    localparam int unsigned POS_W       = 14,
    localparam int unsigned WORD_W      = 256,
    localparam int unsigned WORD_ADDR_W = 10
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic signed [            7:0] bin,
    input  logic        [     SLOT_W-1:0] slot,
    input  logic        [            7:0] flags,
    input  logic        [            7:0] exponent,
    input  logic        [     TIME_W-1:0] snap_index,
    output logic                          done,
    // Accumulator reads
    output logic                          read_req,
    output logic                          read_bank,
    output logic        [WORD_ADDR_W-1:0] read_word,
    input  logic        [     WORD_W-1:0] read_data,
    // Record beats
    output logic                          rec_valid,
    output logic        [      REC_W-1:0] rec_data,
    output logic                          rec_last,
    input  logic                          rec_ready
);

  localparam int unsigned WORDS_PER_RECORD = 4;
  localparam int unsigned CELLS_PER_RECORD = 32;
  localparam int unsigned RECORDS = (1 << POS_W) / CELLS_PER_RECORD;
  localparam int unsigned RECORD_W = $clog2(RECORDS);
  localparam int unsigned BEATS = 1 + 2 * WORDS_PER_RECORD;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_READ,
    ST_OFFER
  } state_e;

  state_e state;
  logic [RECORD_W-1:0] record;
  logic [2:0] issued;
  logic [2:0] returned;
  logic read_pending;
  logic [3:0] beat;
  logic [WORDS_PER_RECORD-1:0][WORD_W-1:0] words;
  logic [REC_W-1:0] header;
  logic [2:0] data_beat;

  // Issue the four word reads of a record, then offer its beats. The words are buffered before
  // the header is offered, because the record FIFO takes every later beat in consecutive cycles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      record <= '0;
      issued <= '0;
      returned <= '0;
      read_pending <= 1'b0;
      beat <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      read_pending <= read_req;
      if (read_pending) begin
        returned <= returned + 1'b1;
      end

      unique case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_READ;
            record <= '0;
            issued <= '0;
            returned <= '0;
          end
        end

        ST_READ: begin
          if (read_req) begin
            issued <= issued + 1'b1;
          end
          if (returned == 3'(WORDS_PER_RECORD)) begin
            state <= ST_OFFER;
            beat  <= '0;
          end
        end

        ST_OFFER: begin
          if (rec_ready) begin
            beat <= beat + 1'b1;
            if (beat == 4'(BEATS - 1)) begin
              issued   <= '0;
              returned <= '0;
              record   <= record + 1'b1;
              if (record == RECORD_W'(RECORDS - 1)) begin
                state <= ST_IDLE;
                done  <= 1'b1;
              end else begin
                state <= ST_READ;
              end
            end
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // Address the accumulator words
  assign read_req  = (state == ST_READ) && (issued != 3'(WORDS_PER_RECORD));
  assign read_bank = record[RECORD_W-1];
  assign read_word = {record[RECORD_W-2:0], issued[1:0]};

  // Buffer the returned words
  always_ff @(posedge clk) begin
    if (read_pending) begin
      words[returned[1:0]] <= read_data;
    end
  end

  // Register the header once the record's words are in
  // Its fields hold for the whole bin, so taking them here keeps every input off the record port.
  always_ff @(posedge clk) begin
    if ((state == ST_READ) && (returned == 3'(WORDS_PER_RECORD))) begin
      header <= {
        snap_index,
        exponent,
        bin,
        2'b00,
        POS_W'({record, 5'd0}),
        flags,
        2'b00,
        slot,
        8'(BEATS),
        REC_ACQ_SURFACE
      };
    end
  end

  // Select the beat
  assign rec_valid = (state == ST_OFFER);
  assign rec_last = (beat == 4'(BEATS - 1));
  assign data_beat = 3'(beat - 1'b1);
  assign rec_data = (beat == '0) ? header : words[data_beat[2:1]][data_beat[0]*REC_W+:REC_W];

endmodule
