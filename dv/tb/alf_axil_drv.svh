// Register port driver

class alf_axil_drv;
  axil_vif_t vif;
  semaphore lock;
  int timeout = 4000;
  int ready_pct = 70;
  int max_skew = 2;
  longint last_write_cycle;
  longint last_read_cycle;
  int timeouts_in_row;
  bit dead;

  function new(axil_vif_t vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  task idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awprot  <= '0;
    vif.arprot  <= '0;
    vif.awaddr  <= '0;
    vif.araddr  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
  endtask

  function bit coin(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  // One write and one read, presented together; resp is -1 on a timeout or reset
  task access (input bit do_write, input int unsigned waddr, input int unsigned wdata,
               input bit [3:0] wstrb, output int wresp, input bit do_read, input int unsigned raddr,
               output int unsigned rdata, output int rresp);
    int aw_wait;
    int w_wait;
    int ar_wait;
    bit aw_done;
    bit w_done;
    bit b_done;
    bit ar_done;
    bit r_done;
    int cycles;
    lock.get();
    wresp = -1;
    rresp = -1;
    rdata = '0;
    if (dead) begin
      lock.put();
      return;
    end
    aw_wait = int'($urandom_range(max_skew));
    w_wait  = int'($urandom_range(max_skew));
    ar_wait = int'($urandom_range(max_skew));
    aw_done = !do_write;
    w_done  = !do_write;
    b_done  = !do_write;
    ar_done = !do_read;
    r_done  = !do_read;
    vif.awaddr <= 16'(waddr);
    vif.wdata  <= wdata;
    vif.wstrb  <= wstrb;
    vif.araddr <= 16'(raddr);
    cycles = 0;
    while (!(b_done && r_done)) begin
      // Present each channel after its own skew
      vif.awvalid <= !aw_done && aw_wait == 0;
      vif.wvalid  <= !w_done && w_wait == 0;
      vif.arvalid <= !ar_done && ar_wait == 0;
      vif.bready  <= aw_done && w_done && !b_done && coin(ready_pct);
      vif.rready  <= ar_done && !r_done && coin(ready_pct);
      @(posedge vif.clk);
      if (!vif.rst_n) break;
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
      if (ar_wait > 0) ar_wait--;
      if (vif.awvalid && vif.awready) aw_done = 1'b1;
      if (vif.wvalid && vif.wready) w_done = 1'b1;
      if (vif.arvalid && vif.arready) begin
        ar_done = 1'b1;
        last_read_cycle = longint'(now_cycle);
      end
      if (vif.awvalid && vif.awready && (w_done || (vif.wvalid && vif.wready)))
        last_write_cycle = longint'(now_cycle);
      if (vif.wvalid && vif.wready && aw_done && !(vif.awvalid && vif.awready))
        last_write_cycle = longint'(now_cycle);
      if (vif.bvalid && vif.bready && !b_done) begin
        b_done = 1'b1;
        wresp  = int'(vif.bresp);
      end
      if (vif.rvalid && vif.rready && !r_done) begin
        r_done = 1'b1;
        rresp  = int'(vif.rresp);
        rdata  = vif.rdata;
      end
      if (++cycles > timeout) begin
        alf_log::fail($sformatf(
                      "register access timed out (write %0d addr 0x%0h, read %0d addr 0x%0h)",
                      do_write,
                      waddr,
                      do_read,
                      raddr
                      ));
        if (++timeouts_in_row >= 3) begin
          dead = 1'b1;
          alf_log::fail("register port does not respond, later accesses are skipped");
        end
        break;
      end
    end
    if (b_done && r_done) timeouts_in_row = 0;
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready  <= 1'b0;
    vif.rready  <= 1'b0;
    lock.put();
  endtask

  task write(input int unsigned addr, input int unsigned data, output int resp,
             input bit [3:0] strb = 4'hF);
    int unsigned unused_data;
    int unused_resp;
    access (1'b1, addr, data, strb, resp, 1'b0, 0, unused_data, unused_resp);
  endtask

  task read(input int unsigned addr, output int unsigned data, output int resp);
    int unused_resp;
    access (1'b0, 0, 0, 4'h0, unused_resp, 1'b1, addr, data, resp);
  endtask
endclass
