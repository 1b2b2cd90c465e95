// Loop dump queue and arbiter

module bbp_loop_queue
  import bbp_pkg::*;
#(
    parameter  int unsigned NUM_SLICES = 16,
    parameter  int unsigned DEPTH      = 32,
    parameter  int unsigned TAG_W      = 4,
    localparam int unsigned COUNT_W    = $clog2(DEPTH + 1)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
           bbp_dump_if.loop                          dump,
    input  logic            [ ROUNDS-1:0][TAG_W-1:0] restore_count,
    input  logic                                     pop,
    output dump_t                                    head_dump,
    output logic            [  TAG_W-1:0]            head_tag,
    output logic                                     not_empty,
    output logic                                     inflight,
    output logic            [COUNT_W-1:0]            count,
    output logic            [COUNT_W-1:0]            peak
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned SLICE_IDX_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int unsigned ENTRY_W = $bits(dump_t) + TAG_W;
  localparam int unsigned DUMP_W = $bits(dump_t);
  localparam int unsigned COPY_W = 64;
  localparam int unsigned COPIES = (DUMP_W + COPY_W - 1) / COPY_W;

  logic  [ NUM_SLICES-1:0]                 grant_next;
  logic  [SLICE_IDX_W-1:0]                 pick_index;
  logic                                    pick_any;
  logic  [ NUM_SLICES-1:0]                 grant;
  logic  [     COPIES-1:0][NUM_SLICES-1:0] grant_copy;
  logic  [SLICE_IDX_W-1:0]                 last_grant;
  logic  [ NUM_SLICES-1:0]                 candidates;
  logic                                    room;
  logic                                    write_valid;
  dump_t                                   write_dump;
  logic  [      TAG_W-1:0]                 write_tag;
  logic  [      PTR_W-1:0]                 write_ptr;
  logic  [      PTR_W-1:0]                 read_ptr;
  logic  [    ENTRY_W-1:0]                 read_entry;
  logic                                    accept;
  dump_t                                   granted_dump;

  // Output stages
  logic  [    COUNT_W-1:0]                 stored;
  logic                                    fetch;
  logic                                    fetch_valid;
  logic                                    head_valid;
  logic  [    ENTRY_W-1:0]                 head_entry;
  logic                                    head_free;
  logic                                    head_load;
  logic                                    bypass;
  logic                                    ram_write;

  // Pick the next slice after the last grant for the following cycle. The room check counts the
  // grant now on ready rather than the transfer to keep valid out of that path.
  assign candidates = dump.valid & ~grant;
  assign room = ({1'b0, count} + (COUNT_W + 1)'(|grant)) < (COUNT_W + 1)'(DEPTH);

  always_comb begin
    grant_next = '0;
    pick_index = '0;
    pick_any   = 1'b0;
    for (int step = 1; step <= NUM_SLICES; step++) begin
      logic [SLICE_IDX_W:0] candidate;
      candidate = {1'b0, last_grant} + (SLICE_IDX_W + 1)'(step);
      if (candidate >= (SLICE_IDX_W + 1)'(NUM_SLICES)) begin
        candidate = candidate - (SLICE_IDX_W + 1)'(NUM_SLICES);
      end
      if (!pick_any && candidates[candidate[SLICE_IDX_W-1:0]]) begin
        pick_any   = 1'b1;
        pick_index = candidate[SLICE_IDX_W-1:0];
      end
    end
    if (pick_any && room) begin
      grant_next[pick_index] = 1'b1;
    end
  end

  // Register the grant, so ready never depends on valid in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant <= '0;
      last_grant <= SLICE_IDX_W'(NUM_SLICES - 1);
    end else begin
      grant <= grant_next;
      if (|grant_next) begin
        last_grant <= pick_index;
      end
    end
  end

  // Keep one copy of the grant for every 64 bits of the dump. A single grant register would drive
  // about 7,800 inputs of the 16-way dump multiplexer, more than a buffer tree fits in one cycle.
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_copy <= '0;
    end else begin
      grant_copy <= {COPIES{grant_next}};
    end
  end

  // Show the grant straight from its register. A transfer in the first cycle of a reset is dropped
  // by the reset of the write stage, and every slice is reset on the same edge.
  assign accept = |(grant & dump.valid);
  assign dump.ready = grant;

  // Select the granted dump with the copy of its bit group
  always_comb begin
    logic [COPIES*COPY_W-1:0] selected;
    logic [COPIES*COPY_W-1:0] offered;
    selected = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      offered = (COPIES * COPY_W)'(dump.dump[s]);
      for (int c = 0; c < COPIES; c++) begin
        selected[c*COPY_W+:COPY_W] = selected[c*COPY_W+:COPY_W] |
            (offered[c*COPY_W+:COPY_W] & {COPY_W{grant_copy[c][s]}});
      end
    end
    granted_dump = dump_t'(selected[DUMP_W-1:0]);
  end

  // Register the granted dump
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      write_dump <= granted_dump;
      write_tag  <= restore_count[granted_dump.channel[ROUND_W-1:0]];
    end
  end

  // Fill the head register from the RAM's read stage, or straight from the write stage when
  // nothing older is queued. The head entry is then shown from a flop, and the RAM read data never
  // leaves the queue in the cycle it arrives.
  assign head_free = !head_valid || pop;
  assign head_load = fetch_valid && head_free;
  assign bypass = write_valid && (stored == '0) && !fetch_valid && head_free;
  assign ram_write = write_valid && !bypass;
  assign fetch = (stored != '0) && (!fetch_valid || head_load);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      head_valid  <= 1'b0;
    end else begin
      if (fetch) begin
        fetch_valid <= 1'b1;
      end else if (head_load) begin
        fetch_valid <= 1'b0;
      end
      if (head_load || bypass) begin
        head_valid <= 1'b1;
      end else if (pop) begin
        head_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_entry <= read_entry;
    end else if (bypass) begin
      head_entry <= {write_tag, write_dump};
    end
  end

  // Track pointers and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored <= '0;
      count <= '0;
      peak <= '0;
    end else begin
      if (ram_write) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (fetch) begin
        read_ptr <= read_ptr + 1'b1;
      end
      stored <= stored + COUNT_W'(ram_write) - COUNT_W'(fetch);
      count  <= count + COUNT_W'(accept) - COUNT_W'(pop);
      if (count > peak) begin
        peak <= count;
      end
    end
  end

  // Store the entries
  bbp_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_entries (
      .clk  (clk),
      .we   (ram_write),
      .waddr(write_ptr),
      .wdata({write_tag, write_dump}),
      .wmask('1),
      .re   (fetch),
      .raddr(read_ptr),
      .rdata(read_entry)
  );

  // Show the head entry
  assign not_empty = head_valid;
  assign inflight  = write_valid;
  assign head_dump = head_entry[$bits(dump_t)-1:0];
  assign head_tag  = head_entry[ENTRY_W-1:$bits(dump_t)];

endmodule
