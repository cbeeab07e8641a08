// =============================================================================
// bba_code_window.sv : replica RAM, code NCO and hypothesis window
// =============================================================================

module bba_code_window
  import bba_pkg::*;
  import bba_code_pkg::*;
#(
    parameter bit SecondaryEnable = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input queue_head_t                      sequencer_window_head_i,
    input job_event_t                       ingress_window_event_i,
    input sweep_t                           ingress_window_sweep_i,
    input swap_copy_t                       ingress_window_swap_copy_i,
    input slot_config_t [CodeSlotCount-1:0] sequencer_window_slots_i,

    input  replica_req_t                    sequencer_window_replica_i,
    output logic                            window_sequencer_replica_ack_o,
    output logic         [ApbDataWidth-1:0] window_sequencer_replica_rdata_o,

    output logic                   window_ingress_preload_done_o,
    output logic [RecordWidth-1:0] window_ingress_preload_record_o,

    output code_bits_t window_correlator_bits_o
);

  logic                                               fetch_req;
  logic         [ReplicaAddrWidth-1:0]                fetch_addr;
  logic                                               fetch_grant;
  logic                                               preload_req;
  logic         [ReplicaAddrWidth-1:0]                preload_addr;
  logic                                               preload_grant;
  logic         [ReplicaWordWidth-1:0]                ram_rdata;

  logic                                               shadow_claimed;
  logic                                               shadow_claimed_copy;
  window_ctx_t                                        shadow_ctx;
  window_cell_t [        HypCount-1:0]                shadow_cells;

  logic         [   CodeSlotWidth-1:0]                active_slot_q;
  slot_config_t                                       active_setup_q;
  window_cell_t [        HypCount-1:0]                active_cells_q;
  window_cell_t [       SlotCount-1:0][LaneCount-1:0] active_rows;
  logic                                               active_half_q;
  logic                                               swap;
  logic                                               swap_copy;
  logic                                               step;
  logic                                               consume;
  window_cell_t                                       next_cell;
  logic                                               unused_sweep;
  window_cell_t                                       entry_cell;
  window_cell_t [       LaneCount-1:0]                read_row;
  code_bits_t                                         bits_q;

  // ===========================================================================
  // Replica RAM and register access
  // ===========================================================================
  bba_replica_port u_replica_port (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .fetch_port_req_i        (fetch_req),
      .fetch_port_addr_i       (fetch_addr),
      .port_fetch_grant_o      (fetch_grant),
      .preload_port_req_i      (preload_req),
      .preload_port_addr_i     (preload_addr),
      .port_preload_grant_o    (preload_grant),
      .port_window_rdata_o     (ram_rdata),
      .sequencer_port_replica_i(sequencer_window_replica_i),
      .port_sequencer_ack_o    (window_sequencer_replica_ack_o),
      .port_sequencer_rdata_o  (window_sequencer_replica_rdata_o)
  );

  // ===========================================================================
  // Shadow window
  // ===========================================================================
  bba_window_preload #(
      .SecondaryEnable(SecondaryEnable)
  ) u_window_preload (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .sequencer_preload_head_i     (sequencer_window_head_i),
      .ingress_preload_event_i      (ingress_window_event_i),
      .sequencer_preload_slots_i    (sequencer_window_slots_i),
      .window_preload_swap_i        (swap),
      .ingress_preload_start_copy_i (ingress_window_swap_copy_i.event_start),
      .ingress_preload_record_copy_i(ingress_window_swap_copy_i.event_record),
      .preload_port_req_o           (preload_req),
      .preload_port_addr_o          (preload_addr),
      .port_preload_grant_i         (preload_grant),
      .port_preload_rdata_i         (ram_rdata),
      .preload_window_claimed_o     (shadow_claimed),
      .preload_window_claimed_copy_o(shadow_claimed_copy),
      .preload_window_ctx_o         (shadow_ctx),
      .preload_window_cells_o       (shadow_cells),
      .preload_ingress_done_o       (window_ingress_preload_done_o),
      .preload_ingress_record_o     (window_ingress_preload_record_o)
  );

  // The claimed shadow takes over on slot 0 of its job's first sweep
  assign swap = ingress_window_sweep_i.valid
             && (ingress_window_sweep_i.slot == '0)
             && ingress_window_sweep_i.job_first
             && shadow_claimed;

  // The same swap from flops without reset, for the replica RAM request
  assign swap_copy = ingress_window_swap_copy_i.sweep_valid
                  && (ingress_window_swap_copy_i.sweep_slot == '0)
                  && ingress_window_swap_copy_i.sweep_job_first
                  && shadow_claimed_copy;

  // ===========================================================================
  // Code NCO and next chip
  // ===========================================================================
  bba_code_nco u_code_nco (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .window_nco_swap_i  (swap),
      .preload_nco_rate_i (shadow_ctx.code_rate),
      .ingress_nco_valid_i(ingress_window_sweep_i.valid),
      .ingress_nco_slot_i (ingress_window_sweep_i.slot),
      .nco_window_step_o  (step)
  );

  bba_chip_fetch #(
      .SecondaryEnable(SecondaryEnable)
  ) u_chip_fetch (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .window_fetch_swap_i     (swap),
      .window_fetch_swap_copy_i(swap_copy),
      .preload_fetch_start_i   (shadow_ctx.start),
      .preload_fetch_setup_i   (shadow_ctx.slot_config),
      .window_fetch_slot_i     (active_slot_q),
      .window_fetch_setup_i    (active_setup_q),
      .window_fetch_consume_i  (consume),
      .fetch_port_req_o        (fetch_req),
      .fetch_port_addr_o       (fetch_addr),
      .port_fetch_grant_i      (fetch_grant),
      .port_fetch_rdata_i      (ram_rdata),
      .fetch_window_cell_o     (next_cell)
  );

  // A step from the second half of a chip brings in the next chip
  assign consume = step && active_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_setup_q <= '0;
      active_half_q  <= 1'b0;
    end else if (swap) begin
      active_setup_q <= shadow_ctx.slot_config;
      active_half_q  <= shadow_ctx.half;
    end else if (step) begin
      active_half_q <= !active_half_q;
    end
  end

  // The slot forms the replica RAM fetch address, so it has no asynchronous
  // reset, which could move that address while the RAM enable falls.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_slot_q <= '0;
    end else if (swap) begin
      active_slot_q <= shadow_ctx.slot;
    end
  end

  // ===========================================================================
  // Active window
  // ===========================================================================
  assign entry_cell = active_half_q ? next_cell : active_cells_q[0];

  always_ff @(posedge clk_i) begin
    if (swap) begin
      active_cells_q <= shadow_cells;
    end else if (step) begin
      active_cells_q <= {active_cells_q[HypCount-2:0], entry_cell};
    end
  end

  // ===========================================================================
  // Code bits, one row of 16 hypotheses per sweep cycle
  // ===========================================================================
  assign active_rows = active_cells_q;

  // Slots past the last one read row 0, so the mux has no undefined inputs
  always_comb begin
    read_row = active_rows[0];
    for (int unsigned row = 1; row < SlotCount; row++) begin
      if (ingress_window_sweep_i.slot == SlotWidth'(row)) begin
        read_row = active_rows[row];
      end
    end
    if (swap) begin
      read_row = shadow_cells[LaneCount-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
    end else if (ingress_window_sweep_i.valid) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        bits_q.code[lane] <= read_row[lane].code;
        bits_q.sec[lane]  <= read_row[lane].sec;
      end
    end
  end

  assign window_correlator_bits_o = bits_q;

  // Sweep fields the window does not use
  assign unused_sweep = ^{
    ingress_window_sweep_i.i,
    ingress_window_sweep_i.q,
    ingress_window_sweep_i.record,
    ingress_window_sweep_i.job_last,
    ingress_window_sweep_i.dump_first,
    ingress_window_sweep_i.dump_last,
    ingress_window_sweep_i.dump,
    ingress_window_sweep_i.segment,
    ingress_window_sweep_i.segment_last,
    ingress_window_sweep_i.l32,
    ingress_window_sweep_i.shift,
    ingress_window_sweep_i.sec_wipe,
    shadow_ctx.record
  };

endmodule
