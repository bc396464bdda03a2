// AXI4 read slave over the hashed memory image, in order, with random
// AR ready, first-beat latency and R gaps from tb_rdma_pkg's knobs
module tb_axi_rd_slave
  import gw_pkg::*;
  import tb_rdma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        arvalid,
    output logic        arready,
    input  addr_t       araddr,
    input  logic  [7:0] arlen,
    input  logic  [2:0] arsize,
    input  logic  [1:0] arburst,
    input  logic  [3:0] arcache,
    input  logic  [2:0] arprot,
    output logic        rvalid,
    input  logic        rready,
    output data_t       rdata,
    output logic  [1:0] rresp,
    output logic        rlast
);

  typedef struct {
    addr_t       addr;
    int unsigned beats;
    longint      due;
  } burst_t;

  burst_t            bursts          [$];
  longint            cycle;
  int unsigned       beat;
  int unsigned       outstanding;
  int unsigned       max_outstanding;
  int unsigned       errors;
  longint            ar_count;
  longint            r_count;
  logic              ar_wait;
  addr_t             ar_wait_addr;
  logic        [7:0] ar_wait_len;

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("[%0d] axi read slave: %s", cycle, what);
    end
  endtask

  // The master's outputs are flops, so they are checked from the second edge
  // in reset on
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      bursts.delete();
      cycle <= 0;
      beat        = 0;
      outstanding = 0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      ar_wait <= 1'b0;
      if (reset_seen && (arvalid || rready)) begin
        fail("VALID or READY high after the first edge in reset");
      end
    end else begin
      cycle <= cycle + 1;

      // AR
      if (ar_wait && (!arvalid || araddr != ar_wait_addr || arlen != ar_wait_len)) begin
        fail("AR changed before it was accepted");
      end
      if (arvalid && arready) begin
        burst_t burst;
        if (arsize != 3'b101 || arburst != 2'b01 || arcache != 4'b0011 || arprot != 3'b000) begin
          fail($sformatf(
               "AR attributes size %0d burst %0d cache %0h prot %0h",
               arsize,
               arburst,
               arcache,
               arprot
               ));
        end
        if (araddr[4:0] != 0 || arlen >= 8'(MaxReadBurstBeats)) begin
          fail($sformatf("AR addr %h len %0d", araddr, arlen));
        end
        if ((araddr[11:0] + 12'(32 * (int'(arlen) + 1) - 1)) < araddr[11:0]) begin
          fail($sformatf("AR addr %h len %0d crosses 4 KiB", araddr, arlen));
        end
        burst.addr  = araddr;
        burst.beats = int'(arlen) + 1;
        burst.due   = cycle + longint'($urandom_range(latency_max, latency_min));
        bursts.push_back(burst);
        outstanding++;
        ar_count++;
        if (outstanding > max_outstanding) begin
          max_outstanding = outstanding;
        end
      end
      ar_wait      <= arvalid && !arready;
      ar_wait_addr <= araddr;
      ar_wait_len  <= arlen;
      arready      <= chance(ar_ready_pct);

      // R, in AR order
      if (rvalid && rready) begin
        r_count++;
        beat++;
        if (beat == bursts[0].beats) begin
          void'(bursts.pop_front());
          beat = 0;
          outstanding--;
        end
      end
      if ((!rvalid || rready) && bursts.size() != 0 && cycle + 1 >= bursts[0].due && chance(
              r_valid_pct
          )) begin
        automatic addr_t beat_addr = bursts[0].addr + addr_t'(32 * beat);
        rvalid <= 1'b1;
        rdata  <= mem_beat(beat_addr);
        rresp  <= beat_resp(beat_addr);
        rlast  <= (beat + 1 == bursts[0].beats);
      end else if (rready) begin
        rvalid <= 1'b0;
      end
    end
  end

endmodule
