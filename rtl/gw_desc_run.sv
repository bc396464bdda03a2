// Run pass of gw_desc: entry descriptors to read requests and jobs
//
// Each entry beat is held at gw_rdma's output until it has been turned into
// its read requests (the message bytes, or a continuation's chaining state and
// then its blocks) and its job for gw_pad. The requests and the job sit in
// output registers, so the reads of the next entry go out while gw_pad still
// works on the current job.
module gw_desc_run
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        start,
    input logic        run,
    input logic        hold,
    input logic [15:0] entries,

    input  logic  beat_valid,
    input  data_t beat_data,
    output logic  beat_ready,
    output logic  first_step,

    output logic [15:0] slot,
    output logic        done,
    output logic        busy,

    gw_rdreq_if.src msg_req,
    gw_job_if.src   job
);

  localparam logic [32:0] ChainBytes = 33'd32;

  typedef enum logic [1:0] {
    StepFirst,
    StepSecond,
    StepJob
  } step_e;

  step_e             step;
  logic              req_valid;
  logic              job_valid;
  job_kind_e         job_kind;
  logic       [32:0] job_size;

  desc_msg_t         entry_msg;
  desc_cont_t        entry_cont;
  logic              entry_cont_kind;
  logic       [32:0] entry_len;
  logic              advance;

  assign entry_msg = desc_msg_t'(beat_data);
  assign entry_cont = desc_cont_t'(beat_data);
  assign entry_cont_kind = beat_data[3:0] == DescContinue;
  assign entry_len = {entry_msg.len_hi, entry_msg.len_lo};
  assign advance = run && !hold && beat_valid;

  assign beat_ready = step == StepJob && !job_valid && !req_valid;
  assign first_step = step == StepFirst;
  assign done = slot == entries && step == StepFirst && !req_valid && !job_valid;
  assign busy = req_valid || job_valid;

  // Steps of one entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= StepFirst;
      req_valid <= 1'b0;
      job_valid <= 1'b0;
    end else begin
      if (req_valid && msg_req.ready) begin
        req_valid <= 1'b0;
      end
      if (job_valid && job.ready) begin
        job_valid <= 1'b0;
      end

      if (start) begin
        step <= StepFirst;
      end else if (advance) begin
        case (step)
          StepFirst: begin
            if (entry_cont_kind) begin
              if (!req_valid) begin
                step <= StepSecond;
                req_valid <= 1'b1;
              end
            end else if (entry_len == '0) begin
              step <= StepJob;
            end else if (!req_valid) begin
              step <= StepJob;
              req_valid <= 1'b1;
            end
          end
          StepSecond: begin
            if (!req_valid) begin
              step <= StepJob;
              req_valid <= 1'b1;
            end
          end
          StepJob: begin
            if (!job_valid && !req_valid) begin
              step <= StepFirst;
              job_valid <= 1'b1;
            end
          end
          default: step <= StepFirst;
        endcase
      end
    end
  end

  // Entries taken
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      slot <= '0;
    end else begin
      slot <= slot + 16'(run && beat_valid && beat_ready);
    end
  end

  // Job contents, loaded while the job register is free
  always_ff @(posedge clk) begin
    if (!job_valid) begin
      job_kind <= entry_cont_kind ? JobContinue : JobMessage;
      job_size <= entry_cont_kind ? 33'(entry_cont.blocks) : entry_len;
    end
  end

  // Requests, loaded from the held beat while the request register is free.
  // The beat can leave gw_rdma's read port while a request waits, so its
  // fields are only good in the cycle the request is set.
  always_ff @(posedge clk) begin
    if (!req_valid) begin
      if (step == StepFirst && entry_cont_kind) begin
        msg_req.addr <= {entry_cont.chain_addr_hi, entry_cont.chain_addr_lo};
        msg_req.len  <= ChainBytes;
      end else if (entry_cont_kind) begin
        msg_req.addr <= {entry_cont.addr_hi, entry_cont.addr_lo};
        msg_req.len  <= {entry_cont.blocks[26:0], 6'd0};
      end else begin
        msg_req.addr <= {entry_msg.addr_hi, entry_msg.addr_lo};
        msg_req.len  <= entry_len;
      end
    end
  end

  assign msg_req.valid = req_valid;

  // A message job holds its byte count and a continuation its block count,
  // and the other field follows from it
  logic [31:0] job_msg_blocks;

  assign job_msg_blocks = 32'(job_size[32:6]) + (job_size[5:0] >= 6'd56 ? 32'd2 : 32'd1);

  assign job.valid = job_valid;
  assign job.kind = job_kind;
  assign job.len = job_kind == JobContinue ? {job_size[26:0], 6'd0} : job_size;
  assign job.blocks = job_kind == JobContinue ? job_size[31:0] : job_msg_blocks;
  // The job's entry was taken as the job was loaded, and no other entry is
  // taken while it waits
  assign job.slot = slot_t'(slot - 16'd1);
  assign job.batch_last = slot == entries;

endmodule
