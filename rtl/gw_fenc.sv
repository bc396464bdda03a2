// Field encoder. Cell groups wait in a two-entry buffer, and eight lanes turn
// the group at its head into one 256-bit beat of 32-bit BabyBear or KoalaBear
// elements. A Goldilocks group leaves as two beats of four 64-bit elements,
// the lower cells first. Our ready comes from the buffer's second entry
// alone, so gw_wdma's ready stops here. The multiplicity counts go through a
// separate multiply-reduce pipeline that never stalls.
module gw_fenc
  import gw_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
           gw_cfg_if.dst       cfg,
           gw_cell_if.dst      cells,
           gw_wsrc_if.data_src beat,
           gw_redc_if.dst      redc,
    output logic               empty
);

  localparam int unsigned ElementW = 32;
  localparam int unsigned NarrowBytes = 4;
  localparam int unsigned WideCells = GroupCells / 2;

  logic                      koala;
  logic                      goldilocks;
  logic                      montgomery;

  // Group buffer: the head drives the lanes, the spare catches a group that
  // arrives while the head is held
  logic                      head_valid;
  group_t                    head_cells;
  logic     [GroupCells-1:0] head_mask;
  logic                      spare_valid;
  group_t                    spare_cells;
  logic     [GroupCells-1:0] spare_mask;
  logic                      second_half;
  logic                      take;
  logic                      head_done;
  logic                      head_free;

  cell_t                     lane_value  [GroupCells];
  logic     [          30:0] encoded     [GroupCells];
  logic     [GroupCells-1:0] lane_strb;
  logic                      redc_idle;

  // The lanes take the field and encoding from flops one cycle behind cfg,
  // because cfg.field straight through the lanes to the beat does not fit a
  // unit's port budgets. cfg holds both while the unit has work, which the
  // checker asserts.
  field_e    field;
  encoding_e encoding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      field    <= FieldBabyBear;
      encoding <= EncCanonical;
    end else begin
      field    <= cfg.field;
      encoding <= cfg.encoding;
    end
  end

  assign koala      = field == FieldKoalaBear;
  assign goldilocks = field == FieldGoldilocks;
  assign montgomery = encoding == EncMontgomery && !goldilocks;

  // Batch stop drops whatever arrives
  assign cells.ready = !spare_valid || cfg.stop;

  assign take      = cells.valid && !spare_valid && !cfg.stop;
  assign head_done = beat.ready && (!goldilocks || second_half);
  assign head_free = !head_valid || head_done;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      head_valid  <= 1'b0;
      spare_valid <= 1'b0;
      second_half <= 1'b0;
    end else begin
      if (head_free) begin
        head_valid <= spare_valid || take;
      end
      if (head_free) begin
        spare_valid <= 1'b0;
      end else if (take) begin
        spare_valid <= 1'b1;
      end
      if (head_valid && beat.ready && goldilocks) begin
        second_half <= !second_half;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_free) begin
      head_cells <= spare_valid ? spare_cells : cells.cells;
      head_mask  <= spare_valid ? spare_mask : cells.mask;
    end
    if (!spare_valid) begin
      spare_cells <= cells.cells;
      spare_mask  <= cells.mask;
    end
  end

  // Lanes. In Goldilocks the even lanes carry the four cells of the current
  // half, and the odd lanes are the zero upper words.
  always_comb begin
    for (int i = 0; i < GroupCells; i++) begin
      lane_value[i] = head_cells[i];
      lane_strb[i]  = head_mask[i];
    end
    if (goldilocks) begin
      for (int j = 0; j < WideCells; j++) begin
        lane_value[2*j]   = second_half ? head_cells[WideCells+j] : head_cells[j];
        lane_strb[2*j]    = second_half ? head_mask[WideCells+j] : head_mask[j];
        lane_strb[2*j+1]  = lane_strb[2*j];
      end
    end
  end

  for (genvar i = 0; i < GroupCells; i++) begin : g_lane
    gw_fenc_lane u_lane (
        .koala     (koala),
        .montgomery(montgomery),
        .value     (lane_value[i]),
        .encoded   (encoded[i])
    );
  end

  // Beat
  assign beat.valid = head_valid;

  always_comb begin
    for (int i = 0; i < GroupCells; i++) begin
      beat.data[ElementW*i+:ElementW]       = {1'b0, encoded[i]};
      beat.strb[NarrowBytes*i+:NarrowBytes] = {NarrowBytes{lane_strb[i]}};
      if (goldilocks && i % 2 == 1) begin
        beat.data[ElementW*i+:ElementW] = '0;
      end
    end
  end

  // Count encoding
  assign redc.req_ready = 1'b1;

  gw_fenc_redc u_redc (
      .clk      (clk),
      .rst_n    (rst_n),
      .koala    (koala),
      .in_valid (redc.req_valid),
      .in_value (redc.req_value),
      .in_tag   (redc.req_tag),
      .out_valid(redc.rsp_valid),
      .out_value(redc.rsp_value),
      .out_tag  (redc.rsp_tag),
      .idle     (redc_idle)
  );

  assign empty = !head_valid && redc_idle;

endmodule
