// Result slot writer. A hash core hands over each finished digest, already
// in memory byte order, and we hold it in a one-entry buffer until gw_wdma
// has taken its command and its one beat, so the core can go on with the
// next entry meanwhile. Digest m of a batch, counted from 0, goes to slot m,
// and we count slots as an address that loads the result base at batch start
// and steps by one slot per command.
module gw_result
  import gw_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,
         gw_cfg_if.dst    cfg,
         gw_digest_if.dst sha,
         gw_wsrc_if.src   res,
  output logic            empty
);

  localparam int unsigned SlotShift = 5;

  typedef logic [AddrW-1:SlotShift] slot_addr_t;

  logic write_valid;
  logic write_ready;
  data_t write_data;
  logic write_fire;
  logic cmd_fire;
  logic beat_fire;

  logic cmd_q;
  logic beat_q;
  data_t buffer_q;
  slot_addr_t slot_addr_q;

  // Write port. A second hash core gets its own digest port, and the batch's
  // hash picks it here, because only one hash runs in a batch.
  assign write_valid = sha.valid;
  assign write_data = sha.data;
  assign sha.ready = write_ready;

  // Only a second digest waits for the first. Batch stop takes and drops
  // whatever is offered.
  assign write_ready = cfg.stop || !(cmd_q || beat_q);
  assign write_fire = write_valid && write_ready && !cfg.stop;

  assign cmd_fire = res.cmd_valid && res.cmd_ready;
  assign beat_fire = res.valid && res.ready;

  // Command first, then its one beat
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      cmd_q <= 1'b0;
      beat_q <= 1'b0;
    end else if (write_fire) begin
      cmd_q <= 1'b1;
    end else if (cmd_fire) begin
      cmd_q <= 1'b0;
      beat_q <= 1'b1;
    end else if (beat_fire) begin
      beat_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_fire) begin
      buffer_q <= write_data;
    end
  end

  // Slot address. The result base is 32-byte aligned, so only bits 47:5 count.
  always_ff @(posedge clk) begin
    if (cfg.start) begin
      slot_addr_q <= cfg.result_base[AddrW-1:SlotShift];
    end else if (cmd_fire) begin
      slot_addr_q <= slot_addr_q + 1'b1;
    end
  end

  assign res.cmd_valid = cmd_q && !cfg.stop;
  assign res.cmd_addr = {slot_addr_q, SlotShift'(0)};
  assign res.cmd_beats = 32'd1;
  assign res.valid = beat_q && !cfg.stop;
  assign res.data = buffer_q;
  assign res.strb = '1;

  assign empty = !(cmd_q || beat_q);

endmodule
