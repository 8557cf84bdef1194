// dnb_apb_master: APB4 requester (part of dnb_reg_pkg). One access at a time: the setup phase,
// then the access phase held until PREADY (the AMBA APB protocol, sections on write and read
// transfers). Accesses from several threads of a test are serialized by a lock, so a request
// never changes before PREADY; a test that kills an access (disable fork) calls abandon(). A
// PSLVERR on an access the caller expects to succeed is an error of the report.
class dnb_apb_master;
  typedef virtual dnb_apb_vif vif_t;

  vif_t                     vif;
  dnb_dv_pkg::dnb_dv_report rpt;
  string                    name;
  int unsigned              max_wait;  // PREADY wait bound in pclk cycles (watchdog)
  semaphore                 lock;  // one access on the bus at a time
  bit                       held;  // an access holds the lock

  function new(vif_t v, dnb_dv_pkg::dnb_dv_report r, string n);
    vif = v;
    rpt = r;
    name = n;
    max_wait = 2000;
    lock = new(1);
    held = 1'b0;
  endfunction

  // After a test killed an access: the bus idle and the lock free again.
  function void abandon();
    idle();
    if (held) begin
      held = 1'b0;
      lock.put(1);
    end
  endfunction

  function void idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endfunction

  // One access; returns read data and PSLVERR.
  task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
               output bit [31:0] rdata, output bit slverr);
    int unsigned waited;
    lock.get(1);
    held = 1'b1;
    @(posedge vif.clk_i);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'b000;
    @(posedge vif.clk_i);
    vif.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge vif.clk_i);
      waited++;
    end while (!vif.pready && waited < max_wait);
    rpt.check(vif.pready == 1'b1, $sformatf(
              "%s: no PREADY within %0d cycles at 0x%03h", name, max_wait, addr));
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    idle();
    held = 1'b0;
    lock.put(1);
  endtask

  task write(bit [11:0] addr, bit [31:0] data);
    bit [31:0] unused_rdata;
    bit        err;
    access (1'b1, addr, data, 4'hF, unused_rdata, err);
    rpt.check(!err, $sformatf("%s: PSLVERR on write 0x%03h", name, addr));
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    bit err;
    access (1'b0, addr, 32'h0, 4'h0, data, err);
    rpt.check(!err, $sformatf("%s: PSLVERR on read 0x%03h", name, addr));
  endtask
endclass
