// Internal register bus

interface bbp_regbus_if;
  import bbp_pkg::*;

  logic                  req;
  logic                  we;
  logic [REG_ADDR_W-1:0] addr;
  logic [REG_DATA_W-1:0] wdata;
  logic [           3:0] wstrb;
  logic                  ack;
  logic                  err;
  logic [REG_DATA_W-1:0] rdata;

  modport host(
      output req,
      output we,
      output addr,
      output wdata,
      output wstrb,
      input ack,
      input err,
      input rdata
  );

  modport unit(
      input req,
      input we,
      input addr,
      input wdata,
      input wstrb,
      output ack,
      output err,
      output rdata
  );

  modport monitor(
      input req,
      input we,
      input addr,
      input wdata,
      input wstrb,
      input ack,
      input err,
      input rdata
  );
endinterface
