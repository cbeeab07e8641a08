// =============================================================================
// bba_im_formal_counts.sv : sample and missed-window count wrap harness
// =============================================================================

module bba_im_formal_counts
  import bba_im_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Sample port
    input logic                  sample_valid_i,
    input logic [InputWidth-1:0] sample_i_i,
    input logic [InputWidth-1:0] sample_q_i,

    // Requantizer, blanker and notch side of the monitor
    input out_sample_t                      sample_i,
    input logic            [PowerWidth-1:0] floor_i,
    input stage_snapshot_t [StageCount-1:0] stages_i,

    // Register port
    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [ApbAddrWidth-1:0] paddr_i,
    input logic [ApbDataWidth-1:0] pwdata_i,
    input logic [             3:0] pstrb_i,
    input logic [             2:0] pprot_i
);

  localparam logic [ApbAddrWidth-1:0] SampleCountAddr = ApbAddrWidth'(10'h014);
  localparam logic [ApbAddrWidth-1:0] MissedCountAddr = ApbAddrWidth'(10'h018);
  localparam logic [CountWidth-1:0] CountLast = '1;

  // ===========================================================================
  // First cycle
  // ===========================================================================
  // verilator lint_off PROCASSINIT
  logic first_cycle_q = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end


  // ===========================================================================
  // Ingress, monitor and control
  // ===========================================================================
  bank_t           [                 1:0] banks;
  logic                                   current;
  logic                                   commit;
  restart_t                               restart;
  logic                                   done;
  sweep_t                                 sweep;
  logic            [SampleCountWidth-1:0] count;
  logic                                   lost;
  snapshot_t                              snapshot;
  monitor_events_t                        events;
  live_status_t                           live;
  logic            [      CountWidth-1:0] missed;
  logic            [    ApbDataWidth-1:0] prdata;
  logic                                   pready;
  logic                                   pslverr;
  logic                                   irq;

  bba_im_ingress u_ingress (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .sample_valid_i           (sample_valid_i),
      .sample_i_i               (sample_i_i),
      .sample_q_i               (sample_q_i),
      .control_ingress_bank_i   (current),
      .control_ingress_commit_i (commit),
      .control_ingress_restart_i(restart),
      .control_units_banks_i    (banks),
      .ingress_blanker_sweep_o  (sweep),
      .ingress_control_count_o  (count),
      .ingress_control_lost_o   (lost)
  );

  bba_im_monitor u_monitor (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .requant_monitor_sample_i  (sample_i),
      .blanker_monitor_floor_i   (floor_i),
      .notch_monitor_snapshot_i  (stages_i),
      .control_monitor_done_i    (done),
      .monitor_control_snapshot_o(snapshot),
      .monitor_control_events_o  (events),
      .monitor_control_live_o    (live),
      .monitor_control_missed_o  (missed)
  );

  bba_im_control u_control (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .psel_i                    (psel_i),
      .penable_i                 (penable_i),
      .pwrite_i                  (pwrite_i),
      .paddr_i                   (paddr_i),
      .pwdata_i                  (pwdata_i),
      .pstrb_i                   (pstrb_i),
      .pprot_i                   (pprot_i),
      .prdata_o                  (prdata),
      .pready_o                  (pready),
      .pslverr_o                 (pslverr),
      .irq_o                     (irq),
      .ingress_control_count_i   (count),
      .ingress_control_lost_i    (lost),
      .monitor_control_snapshot_i(snapshot),
      .monitor_control_events_i  (events),
      .monitor_control_live_i    (live),
      .monitor_control_missed_i  (missed),
      .control_units_banks_o     (banks),
      .control_ingress_bank_o    (current),
      .control_ingress_commit_o  (commit),
      .control_ingress_restart_o (restart),
      .control_monitor_done_o    (done)
  );

  logic unused_outputs;
  assign unused_outputs = ^{sweep, snapshot, live, pslverr, irq};

  // ===========================================================================
  // Reference counts
  // ===========================================================================
  // Every sample at the port is counted at the end of its cycle, and a window
  // end with IRQ_STATUS.WINDOW set at the start of its output cycle is
  // discarded. Both references wrap at 2^32 like the registers.
  logic                  window_end;
  logic                  read_done;
  logic                  read_samples;
  logic                  read_missed;
  logic [CountWidth-1:0] samples_q;
  logic [CountWidth-1:0] discarded_q;

  assign window_end   = sample_i.valid && sample_i.tag.window_last;
  assign read_done    = psel_i && penable_i && pready && !pwrite_i;
  assign read_samples = read_done && paddr_i == SampleCountAddr;
  assign read_missed  = read_done && paddr_i == MissedCountAddr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      samples_q   <= '0;
      discarded_q <= '0;
    end else begin
      if (sample_valid_i) begin
        samples_q <= samples_q + 1'b1;
      end
      if (window_end && done) begin
        discarded_q <= discarded_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Counts and their reads
  // ===========================================================================
  a_sample_count :
  assert property (@(posedge clk_i) !rst_ni || count == samples_q);

  a_missed_count :
  assert property (@(posedge clk_i) !rst_ni || missed == discarded_q);

  a_sample_read :
  assert property (@(posedge clk_i) !rst_ni || !read_samples || prdata == samples_q);

  a_missed_read :
  assert property (@(posedge clk_i) !rst_ni || !read_missed || prdata == discarded_q);

  // ===========================================================================
  // Wrap witnesses
  // ===========================================================================
  // A read of each count returning 0 after a read of the same count that
  // returned 2^32 - 1, with exactly one event between them.
  logic                  samples_seen_q;
  logic                  missed_seen_q;
  logic [CountWidth-1:0] samples_read_q;
  logic [CountWidth-1:0] missed_read_q;
  logic [           1:0] samples_since_q;
  logic [           1:0] missed_since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      samples_seen_q  <= 1'b0;
      missed_seen_q   <= 1'b0;
      samples_read_q  <= '0;
      missed_read_q   <= '0;
      samples_since_q <= '0;
      missed_since_q  <= '0;
    end else begin
      if (read_samples) begin
        samples_seen_q  <= 1'b1;
        samples_read_q  <= prdata;
        samples_since_q <= 2'(sample_valid_i);
      end else if (sample_valid_i && samples_since_q != 2'd3) begin
        samples_since_q <= samples_since_q + 1'b1;
      end
      if (read_missed) begin
        missed_seen_q  <= 1'b1;
        missed_read_q  <= prdata;
        missed_since_q <= 2'(window_end && done);
      end else if (window_end && done && missed_since_q != 2'd3) begin
        missed_since_q <= missed_since_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Start state and register port
  // ===========================================================================
`ifdef FREE_START
  // Every register starts free and the reset never comes, so the counts can
  // start next to their wrap. The references start at the counts.
  a_no_reset :
  assume property (@(posedge clk_i) rst_ni);

  a_start_samples :
  assume property (@(posedge clk_i) !first_cycle_q || samples_q == count);

  a_start_missed :
  assume property (@(posedge clk_i) !first_cycle_q || discarded_q == missed);

  // The read data of a first-cycle access would come from the free start
  a_start_idle :
  assume property (@(posedge clk_i) !first_cycle_q || !(psel_i && penable_i));

  a_start_unseen :
  assume property (@(posedge clk_i) !first_cycle_q || (!samples_seen_q && !missed_seen_q));
`else
  a_reset_first :
  assume property (@(posedge clk_i) !first_cycle_q || !rst_ni);
`endif

  // An access phase follows a setup phase to the same address, as APB4 has it
  logic                    setup_q;
  logic                    setup_write_q;
  logic [ApbAddrWidth-1:0] setup_addr_q;

  always_ff @(posedge clk_i) begin
    setup_q       <= psel_i && !penable_i;
    setup_write_q <= pwrite_i;
    setup_addr_q  <= paddr_i;
  end

  a_apb_access :
  assume property (@(posedge clk_i)
      !(psel_i && penable_i) || (setup_q && pwrite_i == setup_write_q && paddr_i == setup_addr_q));

  c_sample_wrap :
  cover property (@(posedge clk_i)
      rst_ni && read_samples && prdata == '0 && samples_seen_q && samples_read_q == CountLast &&
      samples_since_q == 2'd1);

  c_missed_wrap :
  cover property (@(posedge clk_i)
      rst_ni && read_missed && prdata == '0 && missed_seen_q && missed_read_q == CountLast &&
      missed_since_q == 2'd1);

endmodule
