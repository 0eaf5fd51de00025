// AXI4 memory model

`include "rds_defs.vh"

module tb_axi_mem (
    input logic clk,
    input logic rst_n,

    input  logic [  3:0] arid,
    input  logic [ 63:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic         arvalid,
    output logic         arready,
    output logic [  3:0] rid,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready,

    input  logic [  3:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         awvalid,
    output logic         awready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready
);
  import top_tb_pkg::*;

  localparam logic [1:0] OKAY = `RDS_AXI_RESP_OKAY;
  localparam logic [1:0] SLVERR = `RDS_AXI_RESP_SLVERR;

  // Knobs
  int read_latency = 200;
  int write_latency = 200;
  int ready_percent = 80;
  string seed_name = "seed_memory";
  int errors = 0;
  rng_t rng;

  initial begin
    void'($value$plusargs("mem_latency=%d", read_latency));
    write_latency = read_latency;
    void'($value$plusargs("mem_write_latency=%d", write_latency));
    void'($value$plusargs("mem_ready=%d", ready_percent));
    void'($value$plusargs("mem_seed=%s", seed_name));
    rng = new(seed_of(seed_name));
    $display("tb_axi_mem: read latency %0d, write latency %0d, ready %0d%%", read_latency,
             write_latency, ready_percent);
  end

  // Outstanding transactions
  typedef struct {
    logic [3:0] id;
    longint unsigned addr;
    int beats;
    int sent;
    longint due;
    bit held;
  } read_t;

  typedef struct {
    longint unsigned addr;
    int beats;
    int received;
    bit failed;
  } write_t;

  typedef struct {
    longint unsigned addr;
    int beats;
    longint due;
    bit failed;
  } response_t;

  read_t reads[$];
  write_t writes[$];
  response_t responses[$];
  int current_read;
  int writes_open;
  longint cycle;

  // Registered outputs, all gated by reset so that nothing moves during it
  logic arready_reg;
  logic awready_reg;
  logic wready_reg;
  logic rvalid_reg;
  logic bvalid_reg;

  assign arready = arready_reg && rst_n;
  assign awready = awready_reg && rst_n;
  assign wready = wready_reg && rst_n;
  assign rvalid = rvalid_reg && rst_n;
  assign bvalid = bvalid_reg && rst_n;
  assign bid = `RDS_AXI_WRITE_ID;

  function automatic void fail(string text);
    errors++;
    $error("tb_axi_mem: cycle %0d: %s", cycle, text);
  endfunction

  // Outstanding transactions, for a hang
  function automatic void show();
    $display("tb_axi_mem: %0d reads, %0d writes awaiting data, %0d responses, %0d held", reads.size(),
             writes.size(), responses.size(), memory.held_reads);
    foreach (reads[k])
    $display("tb_axi_mem: read ID %0d at 0x%016h, %0d of %0d beats sent, held %0d", reads[k].id,
             reads[k].addr, reads[k].sent, reads[k].beats, reads[k].held);
  endfunction

  // Read bursts still open that touch the range
  function automatic int open_reads(longint unsigned addr, longint unsigned length);
    int count = 0;
    foreach (reads[k])
    if (reads[k].addr + 16 * reads[k].beats > addr && reads[k].addr < addr + length) count++;
    return count;
  endfunction

  function automatic bit id_open(logic [3:0] id);
    foreach (reads[k]) if (reads[k].id == id) return 1'b1;
    return 1'b0;
  endfunction

  // Accept a read address
  function automatic void take_read();
    read_t entry;
    entry.id = arid;
    entry.addr = araddr;
    entry.beats = int'(arlen) + 1;
    entry.sent = 0;
    entry.due = cycle + read_latency;
    entry.held = memory.held(araddr, entry.beats);
    if (entry.held) memory.held_reads++;
    memory.read_issued[araddr] = cycle;
    if (id_open(arid)) fail($sformatf("read ID %0d reused while outstanding", arid));
    if (reads.size() >= `RDS_AXI_MAX_READS) fail("more than 16 reads outstanding");
    if (memory.check_regions)
      for (int k = 0; k < entry.beats; k++)
      if (!memory.readable.exists((araddr >> 4) + k))
        fail($sformatf("read of beat 0x%016h outside every buffer", araddr + 16 * k));
    reads.push_back(entry);
  endfunction

  // Accept a write address
  function automatic void take_write();
    write_t entry;
    entry.addr = awaddr;
    entry.beats = int'(awlen) + 1;
    entry.received = 0;
    entry.failed = memory.write_fails(awaddr, entry.beats);
    memory.write_issued[awaddr] = cycle;
    if (writes_open >= `RDS_AXI_MAX_WRITES) fail("more than 8 writes outstanding");
    writes_open++;
    writes.push_back(entry);
  endfunction

  // Accept a write beat
  function automatic void take_beat();
    longint unsigned addr;
    response_t response;
    if (writes.size() == 0) begin
      fail("W beat without an accepted write address");
      return;
    end
    addr = writes[0].addr + 16 * writes[0].received;
    if (memory.check_regions && !memory.writable.exists(addr >> 4))
      fail($sformatf("write of beat 0x%016h outside every buffer", addr));
    if (!writes[0].failed) memory.write_beat(addr, wdata, wstrb);
    writes[0].received++;
    if (wlast != (writes[0].received == writes[0].beats))
      fail($sformatf("WLAST %0d on beat %0d of %0d", wlast, writes[0].received, writes[0].beats));
    if (writes[0].received == writes[0].beats) begin
      response.addr = writes[0].addr;
      response.beats = writes[0].beats;
      response.due = cycle + write_latency;
      response.failed = writes[0].failed;
      responses.push_back(response);
      void'(writes.pop_front());
    end
  endfunction

  // Pick a read that is due, at random among them
  function automatic int pick_read();
    int ready_list[$];
    foreach (reads[k]) begin
      if (reads[k].held && memory.release_holds) reads[k].held = 1'b0;
      if (!reads[k].held && reads[k].due <= cycle) ready_list.push_back(k);
    end
    if (ready_list.size() == 0) return -1;
    return ready_list[rng.below(ready_list.size())];
  endfunction

  function automatic void drive_beat();
    longint unsigned addr = reads[current_read].addr + 16 * reads[current_read].sent;
    rid <= reads[current_read].id;
    rdata <= memory.read_beat(addr);
    rresp <= memory.read_fails(addr) ? SLVERR : OKAY;
    rlast <= (reads[current_read].sent + 1 == reads[current_read].beats);
    rvalid_reg <= 1'b1;
  endfunction

  always @(posedge clk) begin
    cycle++;
    memory.cycle = cycle;
    if (!rst_n) begin
      // Drop every transaction, as the block does
      reads.delete();
      writes.delete();
      responses.delete();
      current_read = -1;
      writes_open = 0;
      memory.held_reads = 0;
      arready_reg <= 1'b0;
      awready_reg <= 1'b0;
      wready_reg <= 1'b0;
      rvalid_reg <= 1'b0;
      bvalid_reg <= 1'b0;
      rlast <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= OKAY;
      bresp <= OKAY;
    end else begin
      // W beats only after their own address handshake
      if (wvalid && writes.size() == 0) fail("WVALID before its write address was accepted");

      // Handshakes of the cycle that ends
      if (arvalid && arready) take_read();
      if (awvalid && awready) take_write();
      if (wvalid && wready) take_beat();
      if (rvalid && rready) begin
        reads[current_read].sent++;
        if (reads[current_read].sent == reads[current_read].beats) begin
          memory.read_done[reads[current_read].addr] = cycle;
          if (reads[current_read].held) memory.held_reads--;
          reads.delete(current_read);
          current_read = -1;
        end
      end
      if (bvalid && bready) begin
        memory.write_done[responses[0].addr] = cycle;
        void'(responses.pop_front());
        writes_open--;
      end

      // Ready with the chosen share of cycles
      arready_reg <= rng.chance(ready_percent);
      awready_reg <= rng.chance(ready_percent);
      wready_reg <= rng.chance(ready_percent);

      // Read data, one burst at a time, paced on RVALID
      if (!(rvalid && !rready)) begin
        rvalid_reg <= 1'b0;
        if (current_read < 0) current_read = pick_read();
        if (current_read >= 0 && rng.chance(ready_percent)) drive_beat();
      end

      // Write responses, in order
      if (!(bvalid && !bready)) begin
        bvalid_reg <= 1'b0;
        if (responses.size() > 0 && responses[0].due <= cycle &&
            !memory.write_held(responses[0].addr, responses[0].beats) &&
            rng.chance(ready_percent)) begin
          bresp <= responses[0].failed ? SLVERR : OKAY;
          bvalid_reg <= 1'b1;
        end
      end
    end
  end

  // Master side of the protocol
  // Reset gates each property through its sampled value, because disable iff would see rst_n
  // after the edge that releases it.
  default clocking cb @(posedge clk);
  endclocking

  ar_held :
  assert property (rst_n && arvalid && !arready |=> !rst_n || arvalid)
  else $error("tb_axi_mem: ARVALID dropped before ARREADY");
  ar_stable :
  assert property (rst_n && arvalid && !arready |=> !rst_n || $stable(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ))
  else $error("tb_axi_mem: read address changed while waiting");
  aw_held :
  assert property (rst_n && awvalid && !awready |=> !rst_n || awvalid)
  else $error("tb_axi_mem: AWVALID dropped before AWREADY");
  aw_stable :
  assert property (rst_n && awvalid && !awready |=> !rst_n || $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ))
  else $error("tb_axi_mem: write address changed while waiting");
  w_held :
  assert property (rst_n && wvalid && !wready |=> !rst_n || wvalid)
  else $error("tb_axi_mem: WVALID dropped before WREADY");
  w_stable :
  assert property (rst_n && wvalid && !wready |=> !rst_n || $stable({wdata, wstrb, wlast}))
  else $error("tb_axi_mem: write data changed while waiting");

  ar_shape :
  assert property (rst_n && arvalid |-> arsize == `RDS_AXI_SIZE_16B &&
                   arburst == `RDS_AXI_BURST_INCR && arcache == `RDS_AXI_CACHE &&
                   arprot == `RDS_AXI_PROT && araddr[3:0] == 4'd0 && arlen < `RDS_AXI_MAX_BEATS)
  else $error("tb_axi_mem: read burst of a wrong shape at 0x%016h", araddr);
  ar_page :
  assert property (rst_n && arvalid |->
                   {1'b0, araddr[11:0]} + 13'd16 * ({5'd0, arlen} + 13'd1) <= 13'd4096)
  else $error("tb_axi_mem: read burst at 0x%016h crosses 4 KiB", araddr);
  aw_shape :
  assert property (rst_n && awvalid |-> awsize == `RDS_AXI_SIZE_16B &&
                   awburst == `RDS_AXI_BURST_INCR && awcache == `RDS_AXI_CACHE &&
                   awprot == `RDS_AXI_PROT && awaddr[3:0] == 4'd0 && awlen < `RDS_AXI_MAX_BEATS &&
                   awid == `RDS_AXI_WRITE_ID)
  else $error("tb_axi_mem: write burst of a wrong shape at 0x%016h", awaddr);
  aw_page :
  assert property (rst_n && awvalid |->
                   {1'b0, awaddr[11:0]} + 13'd16 * ({5'd0, awlen} + 13'd1) <= 13'd4096)
  else $error("tb_axi_mem: write burst at 0x%016h crosses 4 KiB", awaddr);

  // Buffer space is reserved before a read issues, so the master never stalls R or B
  ready_always :
  assert property (rst_n |-> rready && bready)
  else $error("tb_axi_mem: RREADY or BREADY low while out of reset");

  // Nothing starts during reset
  always @(posedge clk)
    if (!rst_n && (arvalid || awvalid || wvalid || rready || bready))
      fail("master drives VALID or READY during reset");

endmodule
