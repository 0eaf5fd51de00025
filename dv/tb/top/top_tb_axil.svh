// Register port master

  class axil_master;
    virtual tb_axil_if vif;
    semaphore write_lock;
    semaphore read_lock;
    longint writes = 0;
    longint reads = 0;

    function new(virtual tb_axil_if bus);
      vif = bus;
      write_lock = new(1);
      read_lock = new(1);
    endfunction

    function longint now();
      return vif.cycle;
    endfunction

    // Quiet the port, as on entry to reset
    function void idle();
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.bready <= 1'b1;
      vif.rready <= 1'b1;
      vif.wstrb <= 4'hF;
      vif.awprot <= 3'd0;
      vif.arprot <= 3'd0;
    endfunction

    // Write one register with strobes and protection; accepted is the cycle of the handshake
    task write_raw(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strobe,
                   input logic [2:0] prot, output longint accepted);
      write_lock.get(1);
      vif.awaddr <= addr;
      vif.wdata <= data;
      vif.wstrb <= strobe;
      vif.awprot <= prot;
      vif.awvalid <= 1'b1;
      vif.wvalid <= 1'b1;
      do @(posedge vif.clk); while (!(vif.awready && vif.wready && vif.rst_n));
      accepted = vif.cycle;
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      vif.wstrb <= 4'hF;
      vif.awprot <= 3'd0;
      do @(posedge vif.clk); while (!vif.bvalid);
      writes++;
      write_lock.put(1);
    endtask

    task write_at(input logic [15:0] addr, input logic [31:0] data, output longint accepted);
      write_raw(addr, data, 4'hF, 3'd0, accepted);
    endtask

    task write(input logic [15:0] addr, input logic [31:0] data);
      longint accepted;
      write_at(addr, data, accepted);
    endtask

    task read_raw(input logic [15:0] addr, input logic [2:0] prot, output logic [31:0] data,
                  output longint accepted);
      read_lock.get(1);
      vif.araddr <= addr;
      vif.arprot <= prot;
      vif.arvalid <= 1'b1;
      do @(posedge vif.clk); while (!(vif.arready && vif.rst_n));
      accepted = vif.cycle;
      vif.arvalid <= 1'b0;
      vif.arprot <= 3'd0;
      do @(posedge vif.clk); while (!vif.rvalid);
      data = vif.rdata;
      reads++;
      read_lock.put(1);
    endtask

    task read(input logic [15:0] addr, output logic [31:0] data);
      longint accepted;
      read_raw(addr, 3'd0, data, accepted);
    endtask

    task read_at(input logic [15:0] addr, output logic [31:0] data, output longint accepted);
      read_raw(addr, 3'd0, data, accepted);
    endtask

    // Return at the start of a cycle, so that a request driven now is offered in it
    task start_in(longint cycle);
      while (vif.cycle + 1 < cycle) @(posedge vif.clk);
    endtask

    // Read until (value & mask) == want, for at most limit cycles
    task poll(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] want,
              input int limit, output bit met, output logic [31:0] data);
      longint start = vif.cycle;
      met = 1'b0;
      forever begin
        read(addr, data);
        if ((data & mask) == want) begin
          met = 1'b1;
          break;
        end
        if (vif.cycle - start > limit) break;
        repeat (4) @(posedge vif.clk);
      end
    endtask

    // Read and compare under a mask
    task check(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] want,
               input string what);
      logic [31:0] data;
      read(addr, data);
      if ((data & mask) != want)
        report.error($sformatf("%s: register 0x%04h reads 0x%08h, expected 0x%08h under mask 0x%08h",
                               what, addr, data, want, mask));
    endtask
  endclass

  function automatic logic [15:0] queue_reg(int queue, logic [5:0] offset);
    return `RDS_REG_QUEUE + `RDS_REG_QUEUE_STRIDE * queue[3:0] + {10'd0, offset};
  endfunction
