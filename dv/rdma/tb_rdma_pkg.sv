// Memory image and response map seen by the read slave model
package tb_rdma_pkg;
  import gw_pkg::*;

  // Memory contents are a hash of the byte address, so any range can be
  // read back without storing it.
  logic [63:0] mem_seed = 64'h0123_4567_89ab_cdef;

  // One beat in err_period (0: none) answers SLVERR or DECERR
  int unsigned err_period = 0;

  // Slave timing
  int unsigned ar_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned latency_min = 1;
  int unsigned latency_max = 1;

  function automatic logic [63:0] mix(logic [63:0] value);
    logic [63:0] x;
    x = value * 64'h9e37_79b9_7f4a_7c15;
    x = x ^ (x >> 29);
    x = x * 64'hbf58_476d_1ce4_e5b9;
    x = x ^ (x >> 32);
    return x;
  endfunction

  function automatic logic [7:0] mem_byte(addr_t addr);
    return mix({16'd0, addr} ^ mem_seed) [7:0];
  endfunction

  function automatic data_t mem_beat(addr_t beat_addr);
    data_t beat;
    for (int i = 0; i < BeatBytes; i++) begin
      beat[8*i+:8] = mem_byte(beat_addr + addr_t'(i));
    end
    return beat;
  endfunction

  function automatic logic [1:0] beat_resp(addr_t beat_addr);
    logic [63:0] h;
    if (err_period == 0) begin
      return RespOkay;
    end
    h = mix({16'd0, beat_addr} ^ ~mem_seed);
    if (h[31:0] % err_period != 0) begin
      return RespOkay;
    end
    return h[32] ? RespSlverr : RespDecerr;
  endfunction

  // Any error beat among the AXI beats holding [addr, addr + bytes)
  function automatic logic range_err(addr_t addr, int unsigned bytes);
    addr_t first = {addr[AddrW-1:5], 5'd0};
    addr_t last = addr + addr_t'(bytes) - addr_t'(1);
    for (addr_t beat = first; beat <= last; beat += addr_t'(BeatBytes)) begin
      if (beat_resp(beat) != RespOkay) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned range_err_beats(addr_t addr, logic [32:0] bytes);
    addr_t first = {addr[AddrW-1:5], 5'd0};
    addr_t last = addr + addr_t'(bytes) - addr_t'(1);
    int unsigned count = 0;
    if (err_period == 0) begin
      return 0;
    end
    for (addr_t beat = first; beat <= last; beat += addr_t'(BeatBytes)) begin
      if (beat_resp(beat) != RespOkay) begin
        count++;
      end
    end
    return count;
  endfunction

endpackage
