// AXI4-Lite master for the register port

class tmx_axil_drv;
  virtual tmx_axil_if vif;
  virtual tmx_ctl_if ctl;
  semaphore lock;
  int delay_max = 3;
  bit check_resp = 1'b1;

  // Rising edge at which the last write completed its address and data
  longint last_write_cycle;

  function new(virtual tmx_axil_if axil_vif, virtual tmx_ctl_if ctl_vif);
    vif  = axil_vif;
    ctl  = ctl_vif;
    lock = new(1);
    idle();
  endfunction

  function void idle();
    vif.awvalid = 1'b0;
    vif.awaddr  = '0;
    vif.awprot  = '0;
    vif.wvalid  = 1'b0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.bready  = 1'b0;
    vif.arvalid = 1'b0;
    vif.araddr  = '0;
    vif.arprot  = '0;
    vif.rready  = 1'b0;
  endfunction

  // Every task starts and ends just after a rising edge
  task automatic next_edge();
    @(posedge vif.clk);
    #1;
  endtask

  task automatic random_wait();
    int cycles = (delay_max > 0) ? $urandom_range(delay_max) : 0;
    repeat (cycles) next_edge();
  endtask

  task automatic write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe = 4'hF,
                       bit no_delay = 1'b0);
    lock.get();
    write_unlocked(address, data, strobe, no_delay);
    lock.put();
  endtask

  task automatic write_unlocked(bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
                                bit no_delay);
    longint aw_done;
    longint w_done;
    fork
      begin
        if (!no_delay) random_wait();
        vif.awvalid = 1'b1;
        vif.awaddr  = address;
        vif.awprot  = 3'b000;
        forever begin
          @(negedge vif.clk);
          if (vif.awready) break;
          @(posedge vif.clk);
          #1;
        end
        aw_done = ctl.cycle + 1;
        next_edge();
        vif.awvalid = 1'b0;
      end
      begin
        if (!no_delay) random_wait();
        vif.wvalid = 1'b1;
        vif.wdata  = data;
        vif.wstrb  = strobe;
        forever begin
          @(negedge vif.clk);
          if (vif.wready) break;
          @(posedge vif.clk);
          #1;
        end
        w_done = ctl.cycle + 1;
        next_edge();
        vif.wvalid = 1'b0;
      end
    join
    last_write_cycle = (aw_done > w_done) ? aw_done : w_done;
    if (!no_delay) random_wait();
    vif.bready = 1'b1;
    forever begin
      @(negedge vif.clk);
      if (vif.bvalid) break;
      @(posedge vif.clk);
      #1;
    end
    if (check_resp && vif.bresp != 2'b00)
      tmx_report::error($sformatf("register write %h gave BRESP %0d", address, vif.bresp));
    next_edge();
    vif.bready = 1'b0;
  endtask

  task automatic read(bit [11:0] address, output bit [31:0] data);
    lock.get();
    random_wait();
    vif.arvalid = 1'b1;
    vif.araddr  = address;
    vif.arprot  = 3'b000;
    forever begin
      @(negedge vif.clk);
      if (vif.arready) break;
      @(posedge vif.clk);
      #1;
    end
    next_edge();
    vif.arvalid = 1'b0;
    random_wait();
    vif.rready = 1'b1;
    forever begin
      @(negedge vif.clk);
      if (vif.rvalid) break;
      @(posedge vif.clk);
      #1;
    end
    data = vif.rdata;
    if (check_resp && vif.rresp != 2'b00)
      tmx_report::error($sformatf("register read %h gave RRESP %0d", address, vif.rresp));
    next_edge();
    vif.rready = 1'b0;
    lock.put();
  endtask

  task automatic expect_reg(bit [11:0] address, bit [31:0] expected, bit [31:0] mask = '1,
                            string what = "");
    bit [31:0] value;
    read(address, value);
    if ((value & mask) != (expected & mask))
      tmx_report::error($sformatf(
                        "register %h %s: expected %h got %h (mask %h)",
                        address,
                        what,
                        expected & mask,
                        value & mask,
                        mask
                        ));
  endtask

  // Poll until (value & mask) == expected, or give up after a number of reads
  task automatic poll(bit [11:0] address, bit [31:0] mask, bit [31:0] expected, int limit,
                      output bit [31:0] value, output bit ok);
    ok = 1'b0;
    for (int i = 0; i < limit; i++) begin
      read(address, value);
      if ((value & mask) == expected) begin
        ok = 1'b1;
        return;
      end
      repeat (8) next_edge();
    end
  endtask
endclass
