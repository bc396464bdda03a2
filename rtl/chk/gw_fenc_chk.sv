// Assertions on gw_fenc: beat handshake, strobe shape, batch stop and the
// fixed-latency count pipeline
module gw_fenc_chk
  import gw_pkg::*;
#(
    parameter int unsigned RedcLatency = 5
) (
    input logic            clk,
    input logic            rst_n,
    input logic            stop,
    input field_e          field,
    input encoding_e       encoding,
    input field_e          field_copy,
    input encoding_e       encoding_copy,
    input logic            cell_valid,
    input logic            cell_ready,
    input logic            beat_valid,
    input logic            beat_ready,
    input data_t           beat_data,
    input strb_t           beat_strb,
    input logic            req_valid,
    input logic            req_ready,
    input lkp_idx_t        req_tag,
    input logic            rsp_valid,
    input logic     [31:0] rsp_value,
    input lkp_idx_t        rsp_tag,
    input logic            empty,
    input logic            head_valid,
    input logic            spare_valid
);

  logic                       strb_shape_ok;
  logic     [RedcLatency-1:0] req_taken;
  lkp_idx_t [RedcLatency-1:0] req_tags;

  // Strobes cover whole cells
  always_comb begin
    strb_shape_ok = 1'b1;
    for (int i = 0; i < StrbW; i += 8) begin
      if (field == FieldGoldilocks) begin
        if (beat_strb[i+:8] != '0 && beat_strb[i+:8] != '1) begin
          strb_shape_ok = 1'b0;
        end
      end else begin
        if (beat_strb[i+:4] != '0 && beat_strb[i+:4] != '1) begin
          strb_shape_ok = 1'b0;
        end
        if (beat_strb[i+4+:4] != '0 && beat_strb[i+4+:4] != '1) begin
          strb_shape_ok = 1'b0;
        end
      end
    end
  end

  // Count requests in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_taken <= '0;
    end else begin
      req_taken <= {req_taken[RedcLatency-2:0], req_valid && req_ready};
    end
    req_tags[0] <= req_tag;
    for (int i = 1; i < RedcLatency; i++) begin
      req_tags[i] <= req_tags[i-1];
    end
  end

  // Handshake history
  logic  beat_waiting;
  data_t waiting_data;
  strb_t waiting_strb;
  logic  cell_waiting;
  logic  stop_seen;

  always_ff @(posedge clk) begin
    beat_waiting <= rst_n && !stop && beat_valid && !beat_ready;
    waiting_data <= beat_data;
    waiting_strb <= beat_strb;
    cell_waiting <= rst_n && !stop && cell_valid && !cell_ready;
    stop_seen    <= rst_n && stop;
  end

  // Every property is one expression, so a proof can read them as they are

  // Beat stream
  a_beat_hold :
  assert property (@(posedge clk) !rst_n || stop || !beat_waiting
      || (beat_valid && beat_data == waiting_data && beat_strb == waiting_strb));

  a_beat_strb :
  assert property (@(posedge clk) !rst_n || !beat_valid || strb_shape_ok);

  a_cell_hold :
  assert property (@(posedge clk) !rst_n || stop || !cell_waiting || cell_valid);

  // Batch stop
  a_stop_drains :
  assert property (@(posedge clk) !rst_n || !stop || cell_ready);

  a_stop_no_beat :
  assert property (@(posedge clk) !rst_n || !stop || !stop_seen || !beat_valid);

  // Group buffer: the spare entry fills only behind a held head, and our
  // ready is the spare entry alone
  a_spare_behind_head :
  assert property (@(posedge clk) !rst_n || !spare_valid || head_valid);

  a_ready_own :
  assert property (@(posedge clk) !rst_n || stop || cell_ready == !spare_valid);

  a_empty :
  assert property (@(posedge clk) !rst_n || !empty || (!beat_valid && req_taken == '0));

  // Field and encoding copies, one cycle behind cfg, match it while in use
  a_cfg_copies :
  assert property (@(posedge clk) !rst_n || (empty && !req_valid)
      || (field_copy == field && encoding_copy == encoding));

  // Count pipeline
  a_redc_ready :
  assert property (@(posedge clk) !rst_n || req_ready);

  a_redc_latency :
  assert property (@(posedge clk) !rst_n || rsp_valid == req_taken[RedcLatency-1]);

  a_redc_tag :
  assert property (@(posedge clk) !rst_n || !rsp_valid || rsp_tag == req_tags[RedcLatency-1]);

  a_redc_canonical :
  assert property (@(posedge clk) !rst_n || !rsp_valid
      || rsp_value < ((field == FieldKoalaBear) ? KoalaBearP : BabyBearP));

endmodule

bind gw_fenc gw_fenc_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .stop      (cfg.stop),
    .field     (cfg.field),
    .encoding  (cfg.encoding),
    .field_copy(field),
    .encoding_copy(encoding),
    .cell_valid(cells.valid),
    .cell_ready(cells.ready),
    .beat_valid(beat.valid),
    .beat_ready(beat.ready),
    .beat_data (beat.data),
    .beat_strb (beat.strb),
    .req_valid (redc.req_valid),
    .req_ready (redc.req_ready),
    .req_tag   (redc.req_tag),
    .rsp_valid (redc.rsp_valid),
    .rsp_value (redc.rsp_value),
    .rsp_tag   (redc.rsp_tag),
    .empty     (empty),
    .head_valid (head_valid),
    .spare_valid(spare_valid)
);
