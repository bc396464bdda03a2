// Descriptor line reader for gw_desc
//
// Reads the ring forward from a start pointer in lines of up to 8
// descriptors, each line stopping at the tail, at the end of the ring and,
// when bounded, at the limit. It keeps at most 16 descriptors in flight and
// counts them back as gw_desc takes the beats. Batch stop makes gw_rdma drop
// every descriptor read, so the count is cleared while stop is high.
module gw_desc_fetch
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  addr_t     line_addr,
    output ring_ptr_t line_ptr,
    input  ring_ptr_t ring_index,
    input  ring_ptr_t ring_tail,

    input logic             go,
    input ring_ptr_t        go_ptr,
    input logic             go_bounded,
    input logic      [15:0] go_limit,
    input logic             set_limit,
    input logic      [15:0] limit,
    input logic             halt,
    input logic             stop,
    input logic             beat,

    gw_rdreq_if.src desc_req,

    output logic idle,
    output logic starved
);

  localparam int unsigned LineMax = 8;
  localparam int unsigned InFlightMax = 16;
  localparam int unsigned PtrCountW = RingPtrW;
  localparam int unsigned LeftW = RingPtrW + 1;

  typedef enum logic [1:0] {
    LineWait,
    LineSize,
    LineIssue
  } line_state_e;

  typedef logic [PtrCountW-1:0] count_t;
  typedef logic signed [LeftW-1:0] left_t;

  line_state_e       state;
  logic              active;
  logic              bounded;
  ring_ptr_t         ptr;
  left_t             remaining;
  logic        [4:0] in_flight;

  logic        [3:0] avail;
  logic        [3:0] to_end;
  logic        [3:0] left;
  logic              req_valid;
  logic        [3:0] req_count;

  ring_ptr_t         full_mask;
  ring_ptr_t         index_mask;
  ring_ptr_t         to_end_less;

  assign index_mask  = ring_index;
  assign full_mask   = {index_mask[RingPtrW-2:0], 1'b1};
  assign to_end_less = index_mask & ~ptr;

  function automatic logic [3:0] clip(input count_t value);
    return value >= count_t'(LineMax) ? 4'(LineMax) : value[3:0];
  endfunction

  function automatic logic [3:0] smaller(input logic [3:0] a, input logic [3:0] b);
    return a < b ? a : b;
  endfunction

  logic       more;
  logic       room;
  logic [3:0] line_count;
  logic       issue;

  assign more = !bounded || remaining > 0;
  assign room = in_flight <= 5'(InFlightMax - LineMax);
  assign line_count = smaller(smaller(avail, to_end), left);
  // A limit is added in a cycle without an issue, so one adder updates the
  // descriptors still to request
  assign issue = state == LineSize && active && !halt && !stop && !set_limit && line_count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= LineWait;
      active <= 1'b0;
      bounded <= 1'b0;
      ptr <= '0;
      starved <= 1'b0;
      req_valid <= 1'b0;
    end else begin
      if (go) begin
        active <= 1'b1;
        bounded <= go_bounded;
        ptr <= go_ptr;
        starved <= 1'b0;
      end else if (halt) begin
        active <= 1'b0;
      end else if (set_limit) begin
        bounded <= 1'b1;
      end

      case (state)
        LineWait: begin
          if (active && !go && !halt && !stop && more && room) begin
            state <= LineSize;
          end
        end
        LineSize: begin
          if (issue) begin
            state <= LineIssue;
            req_valid <= 1'b1;
            starved <= 1'b0;
          end else begin
            state   <= LineWait;
            starved <= active && avail == '0;
          end
        end
        // The pointer moves only once the request is taken, because the
        // request address comes straight from it through gw_desc's slot adder
        LineIssue: begin
          if (desc_req.ready) begin
            state <= LineWait;
            req_valid <= 1'b0;
            ptr <= (ptr + ring_ptr_t'(req_count)) & full_mask;
          end
        end
        default: state <= LineWait;
      endcase
    end
  end

  // Line bounds, each clipped to a line, one cycle ahead of the issue. Every
  // LineSize cycle follows a LineWait cycle, so the bounds load every cycle.
  always_ff @(posedge clk) begin
    avail  <= clip((ring_tail - ptr) & full_mask);
    to_end <= to_end_less[RingPtrW-1:3] != '0 ? 4'(LineMax) : 4'(to_end_less[2:0]) + 4'd1;
    left   <= bounded ? clip(count_t'(remaining)) : 4'(LineMax);
    if (issue) begin
      req_count <= line_count;
    end
  end

  // Descriptors still to request. The limit set on a running read is the
  // batch's entry count, two short of its descriptor count, so unbounded
  // reads count down from two and the limit adds to what is left.
  left_t limit_added;
  left_t remaining_step;

  assign limit_added = set_limit && !halt ? left_t'(limit) : '0;
  assign remaining_step = issue ? -left_t'(line_count) : limit_added;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining <= '0;
    end else if (go) begin
      remaining <= go_bounded ? left_t'(go_limit) : left_t'(2);
    end else begin
      remaining <= remaining + remaining_step;
    end
  end

  // Descriptors in flight
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + (issue ? 5'(line_count) : 5'd0) - 5'(beat);
    end
  end

  assign line_ptr = ptr;
  assign desc_req.valid = req_valid;
  assign desc_req.addr = line_addr;
  assign desc_req.len = 33'({req_count, 5'd0});

  assign idle = state == LineWait && in_flight == '0 && !req_valid;

endmodule
