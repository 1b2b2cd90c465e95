// Scheduler configuration RAM port

interface bbp_sched_cfg_if #(
    parameter int unsigned NUM_SLICES = 16
);
  import bbp_pkg::*;

  localparam int unsigned CHAN_ADDR_W = $clog2(NUM_SLICES * CH_PER_SLICE);

  // Registers to RAMs
  logic                   issue;
  logic                   we;
  logic [CHAN_ADDR_W-1:0] channel;
  logic [            1:0] word;
  logic [           31:0] wdata;
  logic [            1:0] read_word;

  // RAMs to registers
  logic [           31:0] read_data;

  modport regs(
      output issue,
      output we,
      output channel,
      output word,
      output wdata,
      output read_word,
      input read_data
  );
  modport store(
      input issue,
      input we,
      input channel,
      input word,
      input wdata,
      input read_word,
      output read_data
  );
endinterface
