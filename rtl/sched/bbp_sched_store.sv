// Scheduler shadow and configuration RAMs

module bbp_sched_store
  import bbp_pkg::*;
#(
    parameter  int unsigned NUM_SLICES   = 16,
    localparam int unsigned NUM_CHANNELS = NUM_SLICES * CH_PER_SLICE,
    localparam int unsigned CHAN_ADDR_W  = $clog2(NUM_CHANNELS)
) (
    input  logic                                    clk,
    input  logic                                    shadow_write,
    input  logic                  [CHAN_ADDR_W-1:0] shadow_channel,
    input  shadow_t                                 shadow_entry,
    input  logic                                    snap_read,
    input  logic                  [CHAN_ADDR_W-1:0] snap_addr,
    output shadow_t                                 shadow_rdata,
    output chan_cfg_t                               cfg_rdata,
           bbp_sched_cfg_if.store                   cfg
);

  localparam int unsigned SHADOW_W = $bits(shadow_t);
  localparam int unsigned CFG_W = $bits(chan_cfg_t);

  chan_cfg_t cfg_write_fields;
  chan_cfg_t cfg_write_mask;

  // Shadow RAM
  bbp_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(SHADOW_W)
  ) u_shadow_ram (
      .clk  (clk),
      .we   (shadow_write),
      .waddr(shadow_channel),
      .wdata(shadow_entry),
      .wmask('1),
      .re   (snap_read),
      .raddr(snap_addr),
      .rdata(shadow_rdata)
  );

  // Place a register word in its configuration fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic chan_cfg_t cfg_fields(input logic [31:0] value);
    chan_cfg_t fields;
    fields.band = value[1:0];
    fields.slot = value[13:8];
    fields.rep_profile = value[18:16];
    fields.data_en = value[24];
    fields.code_len = value[13:0];
    fields.code_div = value[27:16];
    fields.ovl_pilot_len = value[11:0];
    fields.ovl_data_len = value[27:16];
    fields.ovl_data_base = value[10:0];
    fields.int_periods = value[23:16];
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Mark the fields of one register word
  function automatic chan_cfg_t cfg_word_mask(input logic [1:0] word);
    chan_cfg_t mask;
    mask = '0;
    unique case (word)
      2'd0: begin
        mask.band = '1;
        mask.slot = '1;
        mask.rep_profile = '1;
        mask.data_en = 1'b1;
      end
      2'd1: begin
        mask.code_len = '1;
        mask.code_div = '1;
      end
      2'd2: begin
        mask.ovl_pilot_len = '1;
        mask.ovl_data_len  = '1;
      end
      default: begin
        mask.ovl_data_base = '1;
        mask.int_periods   = '1;
      end
    endcase
    return mask;
  endfunction

  // Gather one register word from the configuration fields
  function automatic logic [31:0] cfg_word_value(input chan_cfg_t fields, input logic [1:0] word);
    logic [31:0] value;
    value = '0;
    unique case (word)
      2'd0: begin
        value[1:0] = fields.band;
        value[13:8] = fields.slot;
        value[18:16] = fields.rep_profile;
        value[24] = fields.data_en;
      end
      2'd1: begin
        value[13:0]  = fields.code_len;
        value[27:16] = fields.code_div;
      end
      2'd2: begin
        value[11:0]  = fields.ovl_pilot_len;
        value[27:16] = fields.ovl_data_len;
      end
      default: begin
        value[10:0]  = fields.ovl_data_base;
        value[23:16] = fields.int_periods;
      end
    endcase
    return value;
  endfunction

  // Configuration RAM
  // Every channel keeps its decoded fields in one entry, and a host write changes only the fields
  // of its word through the bit mask. The snapshot and the host never read in the same cycle,
  // because a host access is issued only outside the snapshot.
  assign cfg_write_fields = cfg_fields(cfg.wdata);
  assign cfg_write_mask   = cfg_word_mask(cfg.word);

  bbp_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .clk  (clk),
      .we   (cfg.issue && cfg.we),
      .waddr(cfg.channel),
      .wdata(cfg_write_fields),
      .wmask(cfg_write_mask),
      .re   (snap_read || (cfg.issue && !cfg.we)),
      .raddr(snap_read ? snap_addr : cfg.channel),
      .rdata(cfg_rdata)
  );

  assign cfg.read_data = cfg_word_value(cfg_rdata, cfg.read_word);

endmodule
