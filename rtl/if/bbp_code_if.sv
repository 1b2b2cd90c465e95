// Code store fetch port

interface bbp_code_if #(
    parameter int unsigned NUM_REQ = 17
);
  import bbp_pkg::*;

  logic [    NUM_REQ-1:0]                  req;
  logic [    NUM_REQ-1:0][CODE_ADDR_W-1:0] addr;
  logic [    NUM_REQ-1:0]                  gnt;
  logic [    NUM_REQ-1:0]                  rvalid;
  logic [CODE_WORD_W-1:0]                  rdata;

  modport store(input req, input addr, output gnt, output rvalid, output rdata);
  modport requester(output req, output addr, input gnt, input rvalid, input rdata);
endinterface
