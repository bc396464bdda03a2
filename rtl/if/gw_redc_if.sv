// Count encoding through gw_fenc's Montgomery multiply-reduce
interface gw_redc_if;
  import gw_pkg::*;

  // Responses come back in request order after a fixed latency and cannot be
  // held off, so the requester must sink one every cycle.
  logic req_valid;
  logic req_ready;
  logic [31:0] req_value;
  lkp_idx_t req_tag;

  logic rsp_valid;
  logic [31:0] rsp_value;
  lkp_idx_t rsp_tag;

  modport src(output req_valid, req_value, req_tag, input req_ready, rsp_valid, rsp_value, rsp_tag);
  modport dst(input req_valid, req_value, req_tag, output req_ready, rsp_valid, rsp_value, rsp_tag);
endinterface
