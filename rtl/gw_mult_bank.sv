// One counter bank of gw_mult: a one-entry queue per event lane, a
// round-robin pick of one increment a cycle, and a read-modify-write pipeline
// over a 128-word register file. An increment whose read meets the write of
// the add stage on its own line joins that add instead of reading, so the
// loop holds one add. The maintenance port serves the clearing, encoding and
// flush passes, which run only while the bank is idle.
module gw_mult_bank
  import gw_pkg::*;
#(
    parameter int unsigned IncW = 3
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        kill,
    // Lane queues
    input  logic [     LkpLanes-1:0]                    push,
    input  logic [     LkpLanes-1:0][MultBankAddrW-1:0] push_line,
    input  logic [     LkpLanes-1:0][         IncW-1:0] push_count,   // count minus one
    output logic [     LkpLanes-1:0]                    queued,
    output logic [     LkpLanes-1:0]                    grant,
    output logic                                        busy,
    // Maintenance port
    input  logic                                        maint_re,
    input  logic [MultBankAddrW-1:0]                    maint_raddr,
    input  logic                                        maint_we,
    input  logic [MultBankAddrW-1:0]                    maint_waddr,
    input  logic [       CountW-1:0]                    maint_wdata,
    output logic [       CountW-1:0]                    rdata
);

  localparam int unsigned LaneW = $clog2(LkpLanes);
  localparam int unsigned StepW = IncW + 2;
  localparam int unsigned RamWidth = 64;

  typedef logic [MultBankAddrW-1:0] line_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [StepW-1:0] step_t;

  // Lane queues
  line_t  [LkpLanes-1:0]           queue_line;
  logic   [LkpLanes-1:0][IncW-1:0] queue_count;
  logic   [   LaneW-1:0]           last_lane;
  logic   [   LaneW-1:0]           grant_lane;
  logic   [LkpLanes-1:0]           upper_queued;
  logic   [LkpLanes-1:0]           candidates;
  line_t                           grant_line;
  logic   [    IncW-1:0]           grant_count;

  // Pipeline stages
  logic                            read_valid;
  line_t                           read_line;
  logic   [    IncW-1:0]           read_count;
  logic                            read_merge;
  logic                            add_valid;
  line_t                           add_line;
  logic   [    IncW-1:0]           add_count;
  step_t                           add_step;
  count_t                          add_sum;
  count_t                          write_sum;

  // RAM ports
  logic                            ram_we;
  line_t                           ram_waddr;
  logic   [RamWidth-1:0]           ram_wdata;
  logic                            ram_re;
  line_t                           ram_raddr;
  logic   [RamWidth-1:0]           ram_rdata;

  // Round-robin pick: the lowest queued lane above the one served last, or
  // else the lowest queued lane
  assign upper_queued = queued & ({LkpLanes{1'b1}} << last_lane << 1);
  assign candidates   = upper_queued != '0 ? upper_queued : queued;
  assign grant        = candidates & (~candidates + 1'b1);

  // The pick is one-hot, so the queue read is an AND-OR over the lanes
  always_comb begin
    grant_lane  = '0;
    grant_line  = '0;
    grant_count = '0;
    for (int lane = 0; lane < LkpLanes; lane++) begin
      grant_lane  = grant_lane | (grant[lane] ? LaneW'(lane) : '0);
      grant_line  = grant_line | (grant[lane] ? queue_line[lane] : '0);
      grant_count = grant_count | (grant[lane] ? queue_count[lane] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      queued     <= '0;
      last_lane  <= '0;
      read_valid <= 1'b0;
      add_valid  <= 1'b0;
    end else begin
      queued     <= push | (queued & ~grant);
      read_valid <= |queued;
      add_valid  <= read_valid && !read_merge;
      if (|queued) begin
        last_lane <= grant_lane;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LkpLanes; lane++) begin
      if (push[lane]) begin
        queue_line[lane] <= push_line[lane];
      end
    end
  end

  // Lane k of a group merges at most 8 - k events, so the upper lanes keep
  // fewer count bits and the last lane none
  for (genvar lane = 0; lane < LkpLanes; lane++) begin : g_count
    localparam int unsigned CountBits = $clog2(LkpLanes - lane);

    if (CountBits == 0) begin : g_single
      assign queue_count[lane] = '0;
    end else begin : g_merged
      logic [CountBits-1:0] stored;

      always_ff @(posedge clk) begin
        if (push[lane]) begin
          stored <= push_count[lane][CountBits-1:0];
        end
      end

      always_comb begin
        queue_count[lane] = '0;
        queue_count[lane][CountBits-1:0] = stored;
      end
    end
  end

  always_ff @(posedge clk) begin
    read_line  <= grant_line;
    read_count <= grant_count;
    add_line   <= read_line;
    add_count  <= read_count;
  end

  // Add and write back. The read of an increment on the line being written
  // now would return undefined data, so that increment is added here and
  // leaves the pipeline.
  assign read_merge = read_valid && add_valid && read_line == add_line;
  assign add_step = step_t'(add_count)
      + (read_merge ? step_t'(read_count) + step_t'(2) : step_t'(1));
  assign add_sum = ram_rdata[CountW-1:0] + count_t'(add_step);

  // RAM
  assign ram_re = read_valid || maint_re;
  assign ram_raddr = read_valid ? read_line : maint_raddr;
  assign ram_we = add_valid || maint_we;
  assign ram_waddr = add_valid ? add_line : maint_waddr;
  // Maintenance writes come only while the pipeline is empty, and the shared
  // write data is zero outside the encoding pass, so an OR is enough.
  assign write_sum = add_valid ? add_sum : '0;
  assign ram_wdata = RamWidth'(write_sum | maint_wdata);

  gw_ram_1r1w #(
      .DEPTH(MultBankDepth),
      .WIDTH(RamWidth)
  ) u_ram (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  assign rdata = ram_rdata[CountW-1:0];
  assign busy  = |queued || read_valid || add_valid;

endmodule
