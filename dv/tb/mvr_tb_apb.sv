// APB4 host model

class mvr_tb_apb_host;
  virtual mvr_tb_apb_if vif;
  int timeout = 1000;
  int errors;

  // Idle cycles before each transfer, drawn up to this many
  int idle_max = 0;

  function new(virtual mvr_tb_apb_if vif_value);
    vif = vif_value;
    errors = 0;
  endfunction

  // Drive a step after the edge, so that the design samples it at the next edge in every
  // simulator
  task drive(mvr_pkg::apb_req_t req);
    #1 vif.req = req;
  endtask

  task idle();
    drive('0);
  endtask

  // One transfer starting at the next edge; skip_wait starts in the current cycle
  task transfer(bit write, bit [APB_ADDR_W-1:0] addr, bit [31:0] wdata, bit [3:0] strb,
                output bit [31:0] rdata, output bit slverr, input bit skip_wait = 0);
    mvr_pkg::apb_req_t req = '0;
    mvr_pkg::apb_rsp_t rsp;
    int waited = 0;
    if (!skip_wait && idle_max > 0) repeat ($urandom_range(idle_max, 0)) @(posedge vif.clk_i);
    if (!skip_wait) @(posedge vif.clk_i);
    req.psel   = 1;
    req.paddr  = addr;
    req.pwrite = write;
    req.pwdata = write ? wdata : '0;
    req.pstrb  = write ? strb : 4'h0;
    drive(req);
    @(posedge vif.clk_i);
    req.penable = 1;
    drive(req);
    do begin
      @(negedge vif.clk_i);
      rsp = vif.rsp;
      @(posedge vif.clk_i);
      waited++;
      if (waited > timeout) begin
        errors++;
        $error("APB %s at %03h: no PREADY after %0d cycles", write ? "write" : "read", addr,
               timeout);
        break;
      end
    end while (!rsp.pready);
    rdata = rsp.prdata;
    slverr = rsp.pslverr;
    req = '0;
    drive(req);
  endtask

  task write(bit [APB_ADDR_W-1:0] addr, bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    transfer(1, addr, data, 4'hF, unused, slverr);
  endtask

  task read(bit [APB_ADDR_W-1:0] addr, output bit [31:0] data, output bit slverr);
    transfer(0, addr, '0, 4'h0, data, slverr);
  endtask

  task write_ok(bit [APB_ADDR_W-1:0] addr, bit [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (slverr) begin
      errors++;
      $error("APB write %08h to %03h answered PSLVERR", data, addr);
    end
  endtask

  task read_ok(bit [APB_ADDR_W-1:0] addr, output bit [31:0] data);
    bit slverr;
    read(addr, data, slverr);
    if (slverr) begin
      errors++;
      $error("APB read of %03h answered PSLVERR", addr);
    end
  endtask
endclass
