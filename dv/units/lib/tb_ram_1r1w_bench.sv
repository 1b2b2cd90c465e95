// 1R1W RAM traffic against a model

module tb_ram_1r1w_bench #(
    parameter int unsigned DEPTH      = 64,
    parameter int unsigned WIDTH      = 12,
    parameter int unsigned SEED       = 1,
    parameter int unsigned OPERATIONS = 3000,
    parameter string       NAME       = "1R1W RAM"
) (
    input  logic        clk,
    input  logic        start,
    output logic        finished,
    output int unsigned passed,
    output int unsigned failed
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned WORDS = (WIDTH + 31) / 32;

  logic                     we;
  logic        [ADDR_W-1:0] waddr;
  logic        [ WIDTH-1:0] wdata;
  logic        [ WIDTH-1:0] wmask;
  logic                     re;
  logic        [ADDR_W-1:0] raddr;
  logic        [ WIDTH-1:0] rdata;
  int unsigned              rng;

  bbp_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .wmask(wmask),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  function automatic int unsigned next_random(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic logic [WIDTH-1:0] random_word(ref int unsigned state);
    logic [WORDS*32-1:0] word;
    for (int part = 0; part < int'(WORDS); part++) begin
      word[part*32+:32] = next_random(state);
    end
    return WIDTH'(word);
  endfunction

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s %s", $realtime, NAME, message);
    end
  endtask

  initial begin
    logic [WIDTH-1:0] model[DEPTH];
    logic [WIDTH-1:0] expect_q;
    bit known;
    passed = 0;
    failed = 0;
    finished = 1'b0;
    rng = SEED;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    wmask = '1;
    known = 1'b0;
    wait (start);

    // Fill the RAM with whole words
    for (int index = 0; index < int'(DEPTH); index++) begin
      @(negedge clk);
      we = 1'b1;
      waddr = ADDR_W'(index);
      wdata = random_word(rng);
      wmask = '1;
      model[index] = wdata;
    end

    // Mix reads and writes
    for (int operation = 0; operation < int'(OPERATIONS); operation++) begin
      @(negedge clk);
      if (known) check(rdata == expect_q, "read data");
      we = (next_random(rng) % 2) != 0;
      re = (next_random(rng) % 3) != 0;
      waddr = ADDR_W'(next_random(rng));
      raddr = ((next_random(rng) % 4) == 0) ? waddr : ADDR_W'(next_random(rng));
      wdata = random_word(rng);
      wmask = ((next_random(rng) % 3) == 0) ? random_word(rng) : '1;
      if (re) begin
        expect_q = model[raddr];
        known = 1'b1;
      end
      if (we) model[waddr] = (wdata & wmask) | (model[waddr] & ~wmask);
    end

    // Check the output holds
    @(negedge clk);
    if (known) check(rdata == expect_q, "read data");
    we = 1'b0;
    re = 1'b0;
    repeat (3) @(negedge clk);
    if (known) check(rdata == expect_q, "output held");
    $display("%s: %0d checks passed, %0d failed", NAME, passed, failed);
    finished = 1'b1;
  end

endmodule
