// Replica code word window

module bbp_rep_fetch
  import bbp_pkg::*;
#(
    parameter  int unsigned SLICE_INDEX = 0,
    localparam int unsigned WORD_IDX_W  = CHIP_W - 5
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // The window reads only the code and overlay fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  chan_cfg_t                              cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   load,
    input  logic                 [ WORD_IDX_W-1:0] load_word,
    input  logic                 [      OVL_W-1:0] load_ovl,
    input  logic                                   load_set,
    input  logic                 [      OVL_W-1:0] load_set_ovl,
    input  logic                                   data_load,
    input  logic                 [      OVL_W-1:0] data_load_ovl,
    input  logic                 [      OVL_W-1:0] data_set_ovl,
    input  logic                                   fetch_en,
    input  logic                                   word_shift,
    input  logic                                   ovl_shift,
    input  logic                                   ovl_switch,
    output logic                 [CODE_WORD_W-1:0] pilot_word,
    output logic                 [CODE_WORD_W-1:0] data_word,
    output logic                                   pilot_ovl,
    output logic                                   data_ovl,
    output logic                                   cur_ok,
    output logic                                   all_ok,
           bbp_code_if.requester                   code
);

  localparam int unsigned CODES = 2;
  localparam int unsigned PILOT = 0;
  localparam int unsigned DATA = 1;
  localparam int unsigned CUR = 0;
  localparam int unsigned NEXT = 1;

  typedef enum logic [1:0] {
    KIND_PILOT = 2'd0,
    KIND_DATA  = 2'd1,
    KIND_OVL_P = 2'd2,
    KIND_OVL_D = 2'd3
  } kind_e;

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_REQ,
    FETCH_WAIT
  } fetch_state_e;

  logic         [      CODES-1:0][1:0][ WORD_IDX_W-1:0] word_idx;
  logic         [      CODES-1:0][1:0]                  word_valid;
  logic         [      CODES-1:0][1:0][CODE_WORD_W-1:0] word_data;
  logic         [      CODES-1:0][1:0][      OVL_W-1:0] ovl_idx;
  logic         [      CODES-1:0][1:0]                  ovl_valid;
  logic         [      CODES-1:0][1:0]                  ovl_bit;
  logic                                                 set_pending;
  logic         [      CODES-1:0][1:0][      OVL_W-1:0] set_idx;
  logic         [      CODES-1:0][1:0]                  set_valid;
  logic         [      CODES-1:0][1:0]                  set_bit;

  logic         [ WORD_IDX_W-1:0]                       last_word;
  logic         [      OVL_W-1:0]                       ovl_last;
  logic                                                 ovl_off;
  logic         [      OVL_W-1:0]                       data_first;
  logic         [      OVL_W-1:0]                       data_end;
  logic                                                 data_off;
  logic                                                 data_wait;
  logic         [      CODES-1:0]                       need_word;
  logic         [      CODES-1:0]                       need_ovl;

  fetch_state_e                                         fetch_state;
  kind_e                                                flight_kind;
  logic         [      OVL_W-1:0]                       flight_idx;
  logic                                                 flight_stale;
  logic                                                 req_q;
  logic         [CODE_ADDR_W-1:0]                       addr_q;
  logic                                                 return_valid;
  logic         [CODE_WORD_W-1:0]                       return_word;

  logic                                                 pick_valid;
  kind_e                                                pick_kind;
  logic         [      OVL_W-1:0]                       pick_idx;

  function automatic logic [WORD_IDX_W-1:0] word_after(input logic [WORD_IDX_W-1:0] word,
                                                       input logic [WORD_IDX_W-1:0] last);
    return (word == last) ? '0 : word + 1'b1;
  endfunction

  // Step an overlay bit address, which wraps from the code's last bit to its first
  function automatic logic [OVL_W-1:0] ovl_after(input logic [OVL_W-1:0] address,
                                                 input logic [OVL_W-1:0] first,
                                                 input logic [OVL_W-1:0] last, input logic off);
    return (off || address == last) ? first : address + 1'b1;
  endfunction

  // Register derived limits
  always_ff @(posedge clk) begin
    last_word <= WORD_IDX_W'((cfg.code_len - 1'b1) >> 5);
    ovl_last <= OVL_W'(cfg.ovl_pilot_len - 1'b1);
    ovl_off <= cfg.ovl_pilot_len == '0;
    data_first <= cfg.ovl_data_base;
    data_end <= cfg.ovl_data_base + OVL_W'(cfg.ovl_data_len - 1'b1);
    data_off <= cfg.ovl_data_len == '0;
    need_word[PILOT] <= 1'b1;
    need_word[DATA] <= cfg.data_en;
    need_ovl[PILOT] <= cfg.ovl_pilot_len != '0;
    need_ovl[DATA] <= cfg.data_en && (cfg.ovl_data_len != '0);
  end

  // Read the current entries
  assign pilot_word = word_data[PILOT][CUR];
  assign data_word  = word_data[DATA][CUR];
  assign pilot_ovl  = need_ovl[PILOT] & ovl_bit[PILOT][CUR];
  assign data_ovl   = need_ovl[DATA] & ovl_bit[DATA][CUR];

  // Check the window is filled
  always_comb begin
    cur_ok = 1'b1;
    all_ok = 1'b1;
    for (int c = 0; c < CODES; c++) begin
      if (need_word[c]) begin
        cur_ok &= word_valid[c][CUR];
        all_ok &= word_valid[c][CUR] & word_valid[c][NEXT];
      end
      if (need_ovl[c]) begin
        cur_ok &= ovl_valid[c][CUR];
        all_ok &= ovl_valid[c][CUR] & ovl_valid[c][NEXT];
      end
      if (need_ovl[c] && set_pending) begin
        all_ok &= set_valid[c][CUR] & set_valid[c][NEXT];
      end
    end
  end

  // Pick the most urgent missing entry
  always_comb begin
    pick_valid = 1'b0;
    pick_kind  = KIND_PILOT;
    pick_idx   = '0;

    // The pair for a new index is needed only at a boundary, so it goes last
    for (int e = 1; e >= 0; e--) begin
      for (int c = CODES - 1; c >= 0; c--) begin
        if (set_pending && need_ovl[c] && !set_valid[c][e] && !(c == DATA && data_wait)) begin
          pick_valid = 1'b1;
          pick_kind  = (c == PILOT) ? KIND_OVL_P : KIND_OVL_D;
          pick_idx   = set_idx[c][e];
        end
      end
    end

    for (int e = 1; e >= 0; e--) begin
      for (int c = CODES - 1; c >= 0; c--) begin
        if (need_ovl[c] && !ovl_valid[c][e] && !(c == DATA && data_wait)) begin
          pick_valid = 1'b1;
          pick_kind  = (c == PILOT) ? KIND_OVL_P : KIND_OVL_D;
          pick_idx   = ovl_idx[c][e];
        end
      end
      for (int c = CODES - 1; c >= 0; c--) begin
        if (need_word[c] && !word_valid[c][e]) begin
          pick_valid = 1'b1;
          pick_kind  = (c == PILOT) ? KIND_PILOT : KIND_DATA;
          pick_idx   = OVL_W'(word_idx[c][e]);
        end
      end
    end
  end

  // Drive the requester port
  assign code.req[SLICE_INDEX]  = req_q;
  assign code.addr[SLICE_INDEX] = addr_q;

  // Register the returned word at the slice, because it crosses the die from the code store
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_valid <= 1'b0;
    end else begin
      return_valid <= code.rvalid[SLICE_INDEX];
    end
  end

  always_ff @(posedge clk) begin
    return_word <= code.rdata;
  end

  // Issue one fetch at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_state <= FETCH_IDLE;
      req_q <= 1'b0;
      flight_stale <= 1'b0;
    end else begin
      if (load) begin
        flight_stale <= 1'b1;
      end

      unique case (fetch_state)
        FETCH_IDLE: begin
          if (fetch_en && !load && pick_valid) begin
            fetch_state <= FETCH_REQ;
            req_q <= 1'b1;
            flight_kind <= pick_kind;
            flight_idx <= pick_idx;
            flight_stale <= 1'b0;
            unique case (pick_kind)
              KIND_PILOT:
              addr_q <= {cfg.slot, SLOT_WORD_W'(CODE_PILOT_BASE) + SLOT_WORD_W'(pick_idx)};
              KIND_DATA:
              addr_q <= {cfg.slot, SLOT_WORD_W'(CODE_DATA_BASE) + SLOT_WORD_W'(pick_idx)};
              default:
              addr_q <= {cfg.slot, SLOT_WORD_W'(CODE_OVL_BASE) + SLOT_WORD_W'(pick_idx[OVL_W-1:5])};
            endcase
          end
        end
        FETCH_REQ: begin
          if (code.gnt[SLICE_INDEX]) begin
            fetch_state <= FETCH_WAIT;
            req_q <= 1'b0;
          end
        end
        default: begin
          if (return_valid) begin
            fetch_state <= FETCH_IDLE;
          end
        end
      endcase
    end
  end

  // Shift, load and fill the window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid  <= '0;
      ovl_valid   <= '0;
      set_pending <= 1'b0;
      set_valid   <= '0;
      data_wait   <= 1'b0;
    end else if (load) begin
      for (int c = 0; c < CODES; c++) begin
        word_idx[c][CUR]  <= load_word;
        word_idx[c][NEXT] <= word_after(load_word, last_word);
      end
      ovl_idx[PILOT][CUR] <= load_ovl;
      ovl_idx[PILOT][NEXT] <= ovl_after(load_ovl, '0, ovl_last, ovl_off);
      word_valid <= '0;
      ovl_valid <= '0;

      // Prepare the pair of an index that an entry may set in this round
      set_pending <= load_set;
      set_idx[PILOT][CUR] <= load_set_ovl;
      set_idx[PILOT][NEXT] <= ovl_after(load_set_ovl, '0, ovl_last, ovl_off);
      set_valid <= '0;

      // Hold the data entries until the replica has divided out their indices
      data_wait <= 1'b1;
    end else begin
      logic [CODES-1:0][1:0][ WORD_IDX_W-1:0] next_word_idx;
      logic [CODES-1:0][1:0]                  next_word_valid;
      logic [CODES-1:0][1:0][CODE_WORD_W-1:0] next_word_data;
      logic [CODES-1:0][1:0][      OVL_W-1:0] next_ovl_idx;
      logic [CODES-1:0][1:0]                  next_ovl_valid;
      logic [CODES-1:0][1:0]                  next_ovl_bit;
      logic [CODES-1:0][1:0]                  next_set_valid;
      logic [CODES-1:0][1:0]                  next_set_bit;
      logic [OVL_W-1:0]                       data_cur;
      logic [OVL_W-1:0]                       data_set;

      next_word_idx = word_idx;
      next_word_valid = word_valid;
      next_word_data = word_data;
      next_ovl_idx = ovl_idx;
      next_ovl_valid = ovl_valid;
      next_ovl_bit = ovl_bit;
      next_set_valid = set_valid;
      next_set_bit = set_bit;

      if (word_shift) begin
        for (int c = 0; c < CODES; c++) begin
          next_word_idx[c][CUR] = word_idx[c][NEXT];
          next_word_valid[c][CUR] = word_valid[c][NEXT];
          next_word_data[c][CUR] = word_data[c][NEXT];
          next_word_idx[c][NEXT] = word_after(word_idx[c][NEXT], last_word);
          next_word_valid[c][NEXT] = 1'b0;
        end
      end

      if (ovl_shift) begin
        for (int c = 0; c < CODES; c++) begin
          next_ovl_idx[c][CUR] = ovl_idx[c][NEXT];
          next_ovl_valid[c][CUR] = ovl_valid[c][NEXT];
          next_ovl_bit[c][CUR] = ovl_bit[c][NEXT];
          next_ovl_valid[c][NEXT] = 1'b0;
        end
        next_ovl_idx[PILOT][NEXT] = ovl_after(ovl_idx[PILOT][NEXT], '0, ovl_last, ovl_off);
        next_ovl_idx[DATA][NEXT]  = ovl_after(ovl_idx[DATA][NEXT], data_first, data_end, data_off);
      end

      // Switch to the prepared pair at the step that sets the index
      if (ovl_shift && ovl_switch) begin
        next_ovl_idx   = set_idx;
        next_ovl_valid = set_valid;
        next_ovl_bit   = set_bit;
      end

      // The returned word lands in whichever entry still waits for it, because a shift may
      // have moved the entry since the request left.
      if (fetch_state == FETCH_WAIT && return_valid && !flight_stale) begin
        for (int e = 0; e < 2; e++) begin
          unique case (flight_kind)
            KIND_PILOT, KIND_DATA: begin
              int c;
              c = (flight_kind == KIND_PILOT) ? PILOT : DATA;
              if (!next_word_valid[c][e] && next_word_idx[c][e] == WORD_IDX_W'(flight_idx)) begin
                next_word_valid[c][e] = 1'b1;
                next_word_data[c][e]  = return_word;
              end
            end
            default: begin
              int c;
              c = (flight_kind == KIND_OVL_P) ? PILOT : DATA;
              if (!next_ovl_valid[c][e] && next_ovl_idx[c][e] == flight_idx) begin
                next_ovl_valid[c][e] = 1'b1;
                next_ovl_bit[c][e]   = return_word[flight_idx[4:0]];
              end
              if (set_pending && !next_set_valid[c][e] && set_idx[c][e] == flight_idx) begin
                next_set_valid[c][e] = 1'b1;
                next_set_bit[c][e]   = return_word[flight_idx[4:0]];
              end
            end
          endcase
        end
      end

      // Place the data entries once their indices are known
      // No data fetch is in flight then.
      if (data_load) begin
        data_cur = data_first + data_load_ovl;
        data_set = data_first + data_set_ovl;
        next_ovl_idx[DATA][CUR] = data_cur;
        next_ovl_idx[DATA][NEXT] = ovl_after(data_cur, data_first, data_end, data_off);
        next_ovl_valid[DATA] = '0;
        set_idx[DATA][CUR]  <= data_set;
        set_idx[DATA][NEXT] <= ovl_after(data_set, data_first, data_end, data_off);
        next_set_valid[DATA] = '0;
        data_wait <= 1'b0;
      end

      word_idx <= next_word_idx;
      word_valid <= next_word_valid;
      word_data <= next_word_data;
      ovl_idx <= next_ovl_idx;
      ovl_valid <= next_ovl_valid;
      ovl_bit <= next_ovl_bit;
      set_valid <= next_set_valid;
      set_bit <= next_set_bit;
      if (ovl_shift && ovl_switch) begin
        set_pending <= 1'b0;
      end
    end
  end

endmodule
