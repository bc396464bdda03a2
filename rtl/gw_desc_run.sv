// Run pass of gw_desc: entry descriptors to read requests and jobs
//
// An entry beat is taken only when the request and job registers are both
// free, and everything the entry needs is copied out of it in that cycle:
// the message or block address, the chaining-state address and the length
// field, which is the byte count of a message and the block count of a
// continuation. The request goes out from those registers (the chaining state
// first for a continuation), and the job waits in its own register, so the
// reads of an entry go out while gw_pad still works on the previous job.
module gw_desc_run
  import gw_pkg::*;
#(
    parameter bit RIPEMD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic        run,
    input logic        hold,
    input logic        logup,
    input logic [15:0] offset,
    input logic [15:0] last,

    input  logic  beat_valid,
    input  data_t beat_data,
    input  logic  beat_err,
    output logic  beat_ready,

    output logic done,
    output logic busy,

    gw_rdreq_if.src msg_req,
    gw_job_if.src   job
);

  localparam logic [32:0] ChainBytes = 33'd32;

  // A batch that runs has passed the height check, so no entry has more than
  // 2^22 / 65 SHA-256 blocks or 2^22 / 170 Keccak blocks. A message is then
  // below 2^22 bytes and a continuation below 2^16 blocks, and we keep only
  // those bits of the length field. RIPEMD-160 entries, at 2^22 / 41 blocks,
  // take one bit more.
  localparam int unsigned SizeW = RIPEMD ? 23 : 22;
  localparam int unsigned BlocksW = 17;

  logic                   take;
  logic                   dispatch;
  logic                   req_valid;
  logic                   req_chain;
  logic                   job_valid;
  job_kind_e              job_kind;
  logic       [SizeW-1:0] job_size;
  addr_t                  data_addr;
  logic       [AddrW-1:5] chain_addr;

  desc_msg_t              entry_msg;
  desc_cont_t             entry_cont;
  logic                   entry_cont_kind;
  logic       [SizeW-1:0] entry_len;

  // A message and a continuation keep their address and their length or
  // block count in the same words
  assign entry_msg = desc_msg_t'(beat_data);
  assign entry_cont = desc_cont_t'(beat_data);
  assign entry_cont_kind = entry_msg.dtype == DescContinue;
  assign entry_len = entry_msg.len_lo[SizeW-1:0];

  assign beat_ready = run && !req_valid && !job_valid;
  assign take = beat_valid && beat_ready;
  assign dispatch = take && !beat_err && !hold;
  assign done = offset == last && !req_valid && !job_valid;
  assign busy = req_valid || job_valid;

  // Request and job valid flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_chain <= 1'b0;
      job_valid <= 1'b0;
    end else begin
      if (req_valid && msg_req.ready) begin
        req_valid <= req_chain;
        req_chain <= 1'b0;
      end
      if (job_valid && job.ready) begin
        job_valid <= 1'b0;
      end

      if (dispatch) begin
        req_valid <= entry_cont_kind || entry_len != '0;
        req_chain <= entry_cont_kind;
        job_valid <= 1'b1;
      end
    end
  end

  // Entry fields, copied in the cycle the beat is taken
  always_ff @(posedge clk) begin
    if (dispatch) begin
      job_kind   <= entry_cont_kind ? JobContinue : JobMessage;
      job_size   <= entry_len;
      data_addr  <= {entry_msg.addr_hi, entry_msg.addr_lo};
      chain_addr <= {entry_cont.chain_addr_hi, entry_cont.chain_addr_lo[31:5]};
    end
  end

  // A message job holds its byte count and a continuation its block count,
  // and the other field follows from it
  logic [  SizeW-1:0] job_bytes;
  logic [BlocksW-1:0] job_msg_blocks;

  assign job_bytes = job_kind == JobContinue ? {job_size[SizeW-7:0], 6'd0} : job_size;

  assign msg_req.valid = req_valid;
  assign msg_req.addr = req_chain ? {chain_addr, 5'd0} : data_addr;
  assign msg_req.len = req_chain ? ChainBytes : 33'(job_bytes);

  assign job_msg_blocks = BlocksW'(job_size[SizeW-1:6])
                          + (job_size[5:0] >= 6'd56 ? BlocksW'(2) : BlocksW'(1));

  assign job.valid = job_valid;
  assign job.kind = job_kind;
  assign job.len = 33'(job_bytes);
  assign job.blocks = job_kind == JobContinue ? 32'(job_size[SizeW-7:0]) : 32'(job_msg_blocks);
  // The job's entry was the last one taken, one offset back from the next
  // beat and two past its slot (three in a logUp batch, behind the
  // challenge), and no other is taken while the job or its requests wait
  assign job.slot = slot_t'(offset - (logup ? 16'd3 : 16'd2));
  assign job.batch_last = offset == last;

endmodule
