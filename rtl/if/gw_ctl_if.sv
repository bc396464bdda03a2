// Ring registers and events between gw_regs and gw_desc
interface gw_ctl_if;
  import gw_pkg::*;

  // Register state seen by gw_desc
  logic enable;
  logic abort;
  logic restart;
  addr_t dring_base;
  logic [4:0] dring_log2;
  ring_ptr_t dring_tail;
  addr_t cring_base;
  logic [4:0] cring_log2;
  ring_ptr_t cring_head;

  // Updates and events from gw_desc
  ring_ptr_t dring_head;
  ring_ptr_t cring_tail;
  logic busy;
  logic halted;
  logic ev_done;
  logic ev_error;
  logic ev_halt;
  logic err_valid;
  status_e err_code;
  malformed_e err_reason;
  logic [15:0] err_index;
  addr_t err_addr;
  logic cnt_batch;
  logic cnt_error;

  modport regs(output enable, abort, restart, dring_base, dring_log2, dring_tail, cring_base,
               cring_log2, cring_head,
               input dring_head, cring_tail, busy, halted, ev_done, ev_error, ev_halt,
               err_valid, err_code, err_reason, err_index, err_addr, cnt_batch, cnt_error);
  modport desc(input enable, abort, restart, dring_base, dring_log2, dring_tail, cring_base,
               cring_log2, cring_head,
               output dring_head, cring_tail, busy, halted, ev_done, ev_error, ev_halt,
               err_valid, err_code, err_reason, err_index, err_addr, cnt_batch, cnt_error);
endinterface
