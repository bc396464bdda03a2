// One write source into gw_wdma: address commands and the beats they announce
interface gw_wsrc_if;
  import gw_pkg::*;

  // A command writes beats consecutive 32-byte beats from addr (32-byte
  // aligned); gw_wdma cuts it into bursts. The data beats follow in command
  // order. done pulses when every B of a command has returned, with err set
  // if any of them carried an error. A command of zero beats writes nothing
  // and gets no done.
  logic cmd_valid;
  logic cmd_ready;
  addr_t cmd_addr;
  logic [31:0] cmd_beats;

  logic valid;
  logic ready;
  data_t data;
  strb_t strb;

  logic done;
  logic err;

  modport cmd_src(output cmd_valid, cmd_addr, cmd_beats, input cmd_ready, done, err);
  modport data_src(output valid, data, strb, input ready);
  modport src(output cmd_valid, cmd_addr, cmd_beats, valid, data, strb,
              input cmd_ready, ready, done, err);
  modport dst(input cmd_valid, cmd_addr, cmd_beats, valid, data, strb,
              output cmd_ready, ready, done, err);
  modport mon(input cmd_valid, cmd_ready, cmd_addr, cmd_beats, valid, ready, data, strb, done,
              err);
endinterface
