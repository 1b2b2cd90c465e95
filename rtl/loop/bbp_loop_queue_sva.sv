// Dump queue checks

module bbp_loop_queue_sva #(
    parameter  int unsigned DEPTH   = 32,
    parameter  int unsigned ENTRY_W = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = $clog2(DEPTH)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               pop,
    input logic               write_valid,
    input logic               ram_write,
    input logic               bypass,
    input logic               fetch,
    input logic               fetch_valid,
    input logic               head_valid,
    input logic [ENTRY_W-1:0] head_entry,
    input logic [  PTR_W-1:0] write_ptr,
    input logic [  PTR_W-1:0] read_ptr,
    input logic [COUNT_W-1:0] stored,
    input logic [COUNT_W-1:0] count
);

  // Every entry sits in exactly one stage
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      count == COUNT_W'(write_valid) + stored + COUNT_W'(fetch_valid) + COUNT_W'(head_valid));

  a_stored_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= COUNT_W'(DEPTH));

  // Pops take the head only
  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  a_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_valid && !pop) |=> (head_valid && $stable(
      head_entry
  )));

  // Entries skip the RAM only when nothing older waits
  a_bypass_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      bypass |-> ((stored == '0) && !fetch_valid && (!head_valid || pop)));

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> (ram_write != bypass));

  // Reads meet written words and never the word being written
  a_fetch_stored :
  assert property (@(posedge clk) disable iff (!rst_n) fetch |-> (stored != '0));

  a_fetch_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fetch && ram_write) |-> (read_ptr != write_ptr));

  // A fetched word is moved on before the next one lands
  a_fetch_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fetch && fetch_valid) |-> (!head_valid || pop));

endmodule

bind bbp_loop_queue bbp_loop_queue_sva #(
    .DEPTH  (DEPTH),
    .ENTRY_W(ENTRY_W)
) u_queue_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .pop        (pop),
    .write_valid(write_valid),
    .ram_write  (ram_write),
    .bypass     (bypass),
    .fetch      (fetch),
    .fetch_valid(fetch_valid),
    .head_valid (head_valid),
    .head_entry (head_entry),
    .write_ptr  (write_ptr),
    .read_ptr   (read_ptr),
    .stored     (stored),
    .count      (count)
);
