// =============================================================================
// bba_apb_regs.sv : APB4 slave, staging, slot and status registers
// =============================================================================

module bba_apb_regs
  import bba_pkg::*;
#(
    parameter bit SecondaryEnable    = 1'b1,
    parameter bit DopplerRateEnable  = 1'b1,
    parameter bit NeighborhoodEnable = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [ApbStrbWidth-1:0] pstrb_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    output logic                          regs_records_submit_o,
    output job_desc_t                     regs_records_desc_o,
    output logic                          regs_records_abort_o,
    output logic                          regs_records_abort_all_o,
    output logic      [  JobTagWidth-1:0] regs_records_abort_tag_o,
    input  logic      [              3:0] records_regs_queued_i,
    input  logic      [    RecordWidth:0] records_regs_used_i,
    input  logic      [CodeSlotCount-1:0] records_regs_slot_busy_i,
    input  logic                          records_regs_abort_missed_i,

    input logic report_regs_written_i,
    input logic report_regs_error_i,

    input logic [SampleCountWidth-1:0] ingress_regs_count_i,
    input logic                        ingress_regs_overflow_i,
    input logic                        ingress_regs_running_i,

    output slot_config_t [CodeSlotCount-1:0] regs_window_slots_o,
    output replica_req_t                     regs_window_replica_o,
    input  logic                             window_regs_replica_ack_i,
    input  logic         [ ApbDataWidth-1:0] window_regs_replica_rdata_i,

    output logic irq_o
);

  // ===========================================================================
  // Register offsets and fields
  // ===========================================================================
  localparam logic [ApbAddrWidth-1:0] OffsetId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] OffsetStatus = 12'h004;
  localparam logic [ApbAddrWidth-1:0] OffsetIrqEnable = 12'h008;
  localparam logic [ApbAddrWidth-1:0] OffsetQueueStatus = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] OffsetSampleCount = 12'h010;
  localparam logic [ApbAddrWidth-1:0] OffsetAbort = 12'h014;
  localparam logic [ApbAddrWidth-1:0] OffsetJobTag = 12'h020;
  localparam logic [ApbAddrWidth-1:0] OffsetJobMode = 12'h024;
  localparam logic [ApbAddrWidth-1:0] OffsetJobDwell = 12'h028;
  localparam logic [ApbAddrWidth-1:0] OffsetJobWindow = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] OffsetJobCarrier = 12'h030;
  localparam logic [ApbAddrWidth-1:0] OffsetJobRate = 12'h034;
  localparam logic [ApbAddrWidth-1:0] OffsetJobCodeRate = 12'h038;
  localparam logic [ApbAddrWidth-1:0] OffsetJobThreshold = 12'h03C;
  localparam logic [ApbAddrWidth-1:0] OffsetJobStart = 12'h040;
  localparam logic [ApbAddrWidth-1:0] OffsetJobSubmit = 12'h044;

  // Slot block at 0x100 + 16 s, replica window from 0x800
  localparam logic [4:0] SlotPage = 5'b00010;
  localparam logic [1:0] SlotLengthReg = 2'd0;
  localparam logic [1:0] SlotSecCodeReg = 2'd1;
  localparam logic [1:0] SlotSecCfgReg = 2'd2;
  localparam int unsigned StatusWidth = 4;
  localparam int unsigned SlotRegSelWidth = 2;

  localparam int unsigned StatusReport = 0;
  localparam int unsigned StatusJobError = 1;
  localparam int unsigned StatusAbortMissed = 2;
  localparam int unsigned StatusInputOverflow = 3;

  localparam int unsigned AbortAllBit = 31;

  // ===========================================================================
  // Transfer decode
  // ===========================================================================
  logic                               apb_access;
  logic                               apb_aligned;
  logic                               addr_replica;
  logic                               addr_slot;
  logic         [  CodeSlotWidth-1:0] addr_slot_index;
  logic         [SlotRegSelWidth-1:0] addr_slot_reg;
  logic                               addr_mapped;
  logic                               replica_refused;
  logic                               replica_wait;
  logic                               slot_write_refused;
  logic                               submit_refused;
  logic                               apb_error;
  logic                               apb_done;
  logic                               reg_write;
  logic         [   ApbDataWidth-1:0] strobe_mask;
  logic         [   ApbDataWidth-1:0] read_data;

  logic                               replica_pending_q;
  logic                               replica_done_q;
  logic         [   ApbDataWidth-1:0] replica_rdata_q;
  replica_req_t                       replica_req_q;
  logic                               submit_allowed_q;

  assign apb_access      = psel_i && penable_i;
  assign apb_aligned     = paddr_i[1:0] == 2'b00;
  assign addr_replica    = paddr_i[ApbAddrWidth-1];
  assign addr_slot       = paddr_i[ApbAddrWidth-1:7] == SlotPage;
  assign addr_slot_index = paddr_i[6:4];
  assign addr_slot_reg   = paddr_i[3:2];

  always_comb begin
    addr_mapped = 1'b0;
    if (apb_aligned) begin
      if (addr_replica) begin
        addr_mapped = 1'b1;
      end else if (addr_slot) begin
        addr_mapped = addr_slot_reg != 2'd3;
      end else begin
        case (paddr_i)
          OffsetId, OffsetStatus, OffsetIrqEnable, OffsetQueueStatus, OffsetSampleCount,
          OffsetAbort, OffsetJobTag, OffsetJobMode, OffsetJobDwell, OffsetJobWindow,
          OffsetJobCarrier, OffsetJobRate, OffsetJobCodeRate, OffsetJobThreshold,
          OffsetJobStart, OffsetJobSubmit:
          addr_mapped = 1'b1;
          default: addr_mapped = 1'b0;
        endcase
      end
    end
  end

  // Refusals
  assign replica_refused = addr_mapped && addr_replica && pwrite_i
                           && records_regs_slot_busy_i[paddr_i[10:8]]
                           && !replica_pending_q && !replica_done_q;
  assign slot_write_refused = addr_mapped && addr_slot && pwrite_i
                              && records_regs_slot_busy_i[addr_slot_index];
  assign submit_refused = paddr_i == OffsetJobSubmit && pwrite_i && !submit_allowed_q;

  assign apb_error = !addr_mapped || replica_refused || slot_write_refused || submit_refused;

  // Replica accesses hold the transfer until the code window answers
  assign replica_wait = addr_mapped && addr_replica && !replica_refused && !replica_done_q;

  // Every flop is held in reset, so only the response needs the reset gate
  assign apb_done = apb_access && !replica_wait;
  assign pready_o = rst_ni && apb_done;
  assign pslverr_o = rst_ni && apb_done && apb_error;
  assign reg_write = apb_done && !apb_error && pwrite_i && !addr_replica;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < ApbStrbWidth; byte_index++) begin
      strobe_mask[8*byte_index+:8] = {8{pstrb_i[byte_index]}};
    end
  end

  function automatic logic [ApbDataWidth-1:0] merge_strobes(input logic [ApbDataWidth-1:0] current,
                                                            input logic [ApbDataWidth-1:0] written,
                                                            input logic [ApbDataWidth-1:0] mask);
    return (written & mask) | (current & ~mask);
  endfunction

  // ===========================================================================
  // Staging registers
  // ===========================================================================
  job_desc_t                    staged_q;
  logic      [ApbDataWidth-1:0] word_tag;
  logic      [ApbDataWidth-1:0] word_mode;
  logic      [ApbDataWidth-1:0] word_dwell;
  logic      [ApbDataWidth-1:0] word_window;
  logic      [ApbDataWidth-1:0] word_rate;
  logic      [ApbDataWidth-1:0] word_threshold;
  logic      [ApbDataWidth-1:0] merged_tag;
  logic      [ApbDataWidth-1:0] merged_mode;
  logic      [ApbDataWidth-1:0] merged_dwell;
  logic      [ApbDataWidth-1:0] merged_window;
  logic      [ApbDataWidth-1:0] merged_carrier;
  logic      [ApbDataWidth-1:0] merged_rate;
  logic      [ApbDataWidth-1:0] merged_code_rate;
  logic      [ApbDataWidth-1:0] merged_threshold;
  logic      [ApbDataWidth-1:0] merged_start;

  assign word_tag = ApbDataWidth'(staged_q.tag);
  assign word_mode = {22'd0, staged_q.sec_wipe, staged_q.immediate, 5'd0, staged_q.slot};
  assign word_dwell = {7'd0, staged_q.l32, 1'b0, staged_q.k, 7'd0, staged_q.m};
  assign word_window = {4'd0, staged_q.sec_index, staged_q.sec_pos, staged_q.half, staged_q.chip};
  assign word_rate = {8'd0, staged_q.doppler_rate};
  assign word_threshold = ApbDataWidth'(staged_q.threshold);

  assign merged_tag = merge_strobes(word_tag, pwdata_i, strobe_mask);
  assign merged_mode = merge_strobes(word_mode, pwdata_i, strobe_mask);
  assign merged_dwell = merge_strobes(word_dwell, pwdata_i, strobe_mask);
  assign merged_window = merge_strobes(word_window, pwdata_i, strobe_mask);
  assign merged_carrier = merge_strobes(staged_q.carrier_freq, pwdata_i, strobe_mask);
  assign merged_rate = merge_strobes(word_rate, pwdata_i, strobe_mask);
  assign merged_code_rate = merge_strobes(staged_q.code_rate, pwdata_i, strobe_mask);
  assign merged_threshold = merge_strobes(word_threshold, pwdata_i, strobe_mask);
  assign merged_start = merge_strobes(staged_q.start_time, pwdata_i, strobe_mask);

  // Reserved bits of the written words
  logic unused_staging_bits;
  assign unused_staging_bits = ^{merged_tag[31:16], merged_mode[31:10], merged_mode[7:3],
                                 merged_dwell[31:25], merged_dwell[23], merged_dwell[15:9],
                                 merged_window[31:28], merged_rate[31:24],
                                 merged_threshold[31:24]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= '0;
    end else if (reg_write) begin
      case (paddr_i)
        OffsetJobTag:       staged_q.tag <= merged_tag[JobTagWidth-1:0];
        OffsetJobMode: begin
          staged_q.slot      <= merged_mode[2:0];
          staged_q.immediate <= merged_mode[8];
          staged_q.sec_wipe  <= merged_mode[9];
        end
        OffsetJobDwell: begin
          staged_q.m   <= merged_dwell[8:0];
          staged_q.k   <= merged_dwell[22:16];
          staged_q.l32 <= merged_dwell[24];
        end
        OffsetJobWindow: begin
          staged_q.chip      <= merged_window[10:0];
          staged_q.half      <= merged_window[11];
          staged_q.sec_pos   <= merged_window[22:12];
          staged_q.sec_index <= merged_window[27:23];
        end
        OffsetJobCarrier:   staged_q.carrier_freq <= merged_carrier;
        OffsetJobRate:      staged_q.doppler_rate <= merged_rate[RateWidth-1:0];
        OffsetJobCodeRate:  staged_q.code_rate <= merged_code_rate;
        OffsetJobThreshold: staged_q.threshold <= merged_threshold[ThresholdWidth-1:0];
        OffsetJobStart:     staged_q.start_time <= merged_start;
        default:            ;
      endcase
    end
  end

  // ===========================================================================
  // Code slot registers
  // ===========================================================================
  slot_config_t [CodeSlotCount-1:0] slots_q;

  for (genvar slot = 0; slot < CodeSlotCount; slot++) begin : g_slot
    logic                    slot_write;
    logic [ApbDataWidth-1:0] word_length;
    logic [ApbDataWidth-1:0] word_sec_cfg;
    logic [ApbDataWidth-1:0] merged_length;
    logic [ApbDataWidth-1:0] merged_sec_code;
    logic [ApbDataWidth-1:0] merged_sec_cfg;

    assign slot_write      = reg_write && addr_slot && addr_slot_index == slot;
    assign word_length     = ApbDataWidth'(slots_q[slot].code_length);
    assign word_sec_cfg    = {5'd0, slots_q[slot].sec_chip_length, 10'd0, slots_q[slot].sec_length};
    assign merged_length   = merge_strobes(word_length, pwdata_i, strobe_mask);
    assign merged_sec_code = merge_strobes(slots_q[slot].sec_code, pwdata_i, strobe_mask);
    assign merged_sec_cfg  = merge_strobes(word_sec_cfg, pwdata_i, strobe_mask);

    logic unused_slot_bits;
    assign unused_slot_bits = ^{merged_length[31:11], merged_sec_cfg[31:27], merged_sec_cfg[15:6]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slots_q[slot] <= '0;
      end else if (slot_write) begin
        case (addr_slot_reg)
          SlotLengthReg:  slots_q[slot].code_length <= merged_length[ChipWidth-1:0];
          SlotSecCodeReg: slots_q[slot].sec_code <= merged_sec_code;
          SlotSecCfgReg: begin
            slots_q[slot].sec_chip_length <= merged_sec_cfg[26:16];
            slots_q[slot].sec_length      <= merged_sec_cfg[5:0];
          end
          default:        ;
        endcase
      end
    end
  end

  assign regs_window_slots_o = slots_q;

  // ===========================================================================
  // Submit check
  // ===========================================================================
  // The check is registered, which is exact because an APB access phase always
  // follows a setup cycle in which the previous write has already landed.
  logic [     ChipWidth-1:0] staged_code_length;
  logic [     ChipWidth-1:0] staged_sec_chip_length;
  logic [SecLengthWidth-1:0] staged_sec_length;
  logic [      MWidth+5-1:0] segment_samples;
  logic                      dwell_legal;
  logic                      slot_programmed;
  logic                      window_legal;
  logic                      queue_has_room;

  assign staged_code_length = slots_q[staged_q.slot].code_length;
  assign staged_sec_chip_length = slots_q[staged_q.slot].sec_chip_length;
  assign staged_sec_length = slots_q[staged_q.slot].sec_length;
  assign segment_samples = staged_q.l32 ? {staged_q.m, 5'd0} : {1'b0, staged_q.m, 4'd0};

  assign dwell_legal = staged_q.m >= MWidth'(MMin)
                       && staged_q.k != '0 && staged_q.k <= KWidth'(KMax)
                       && segment_samples <= (MWidth + 5)'(SegmentSamplesMax);

  assign slot_programmed = staged_code_length >= ChipWidth'(CodeLengthMin)
                           && staged_code_length <= ChipWidth'(CodeLengthMax)
                           && staged_sec_chip_length != '0
                           && staged_sec_chip_length <= ChipWidth'(CodeLengthMax)
                           && staged_sec_length != '0
                           && staged_sec_length <= SecLengthWidth'(SecCodeMax);

  assign window_legal = staged_q.chip < staged_code_length
                        && staged_q.sec_pos < staged_sec_chip_length
                        && SecLengthWidth'(staged_q.sec_index) < staged_sec_length;

  assign queue_has_room = records_regs_queued_i < 4'(QueueDepth)
                          && records_regs_used_i < (RecordWidth + 1)'(RecordCount);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      submit_allowed_q <= 1'b0;
    end else begin
      submit_allowed_q <= dwell_legal && slot_programmed && window_legal && queue_has_room;
    end
  end

  // Features left out of the build are cleared in the queued job
  always_comb begin
    regs_records_desc_o = staged_q;
    if (!SecondaryEnable) begin
      regs_records_desc_o.sec_wipe = 1'b0;
    end
    if (!DopplerRateEnable) begin
      regs_records_desc_o.doppler_rate = '0;
    end
  end

  assign regs_records_submit_o = reg_write && paddr_i == OffsetJobSubmit;

  // ===========================================================================
  // Abort command
  // ===========================================================================
  logic                   abort_q;
  logic                   abort_all_q;
  logic [JobTagWidth-1:0] abort_tag_q;
  logic                   abort_write;

  assign abort_write = reg_write && paddr_i == OffsetAbort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_all_q <= 1'b0;
      abort_tag_q <= '0;
    end else if (abort_write) begin
      abort_all_q <= pwdata_i[AbortAllBit];
      abort_tag_q <= pwdata_i[JobTagWidth-1:0];
    end
  end

  assign regs_records_abort_o     = abort_q;
  assign regs_records_abort_all_o = abort_all_q;
  assign regs_records_abort_tag_o = abort_tag_q;

  // ===========================================================================
  // Status, interrupt enables and interrupt
  // ===========================================================================
  logic [StatusWidth-1:0] status_q;
  logic [StatusWidth-1:0] status_d;
  logic [StatusWidth-1:0] status_set;
  logic [StatusWidth-1:0] status_clear;
  logic [StatusWidth-1:0] irq_enable_q;
  logic [StatusWidth-1:0] irq_enable_d;
  logic                   irq_q;

  always_comb begin
    status_set                      = '0;
    status_set[StatusReport]        = report_regs_written_i;
    status_set[StatusJobError]      = report_regs_error_i;
    status_set[StatusAbortMissed]   = records_regs_abort_missed_i;
    status_set[StatusInputOverflow] = ingress_regs_overflow_i;
  end

  // A clearing write that meets its event leaves the bit set
  assign status_clear = (reg_write && paddr_i == OffsetStatus && pstrb_i[0])
                        ? pwdata_i[StatusWidth-1:0] : '0;
  assign status_d = (status_q & ~status_clear) | status_set;

  assign irq_enable_d = (reg_write && paddr_i == OffsetIrqEnable && pstrb_i[0])
                        ? pwdata_i[StatusWidth-1:0] : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q     <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      status_q     <= status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Replica window
  // ===========================================================================
  logic replica_issue;

  assign replica_issue = apb_access && addr_mapped && addr_replica && !replica_refused
                         && !replica_pending_q && !replica_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replica_pending_q <= 1'b0;
      replica_done_q    <= 1'b0;
    end else begin
      replica_pending_q <= replica_issue || (replica_pending_q && !window_regs_replica_ack_i);
      replica_done_q    <= replica_pending_q && window_regs_replica_ack_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replica_req_q <= '0;
    end else if (replica_issue) begin
      replica_req_q.write <= pwrite_i;
      replica_req_q.slot  <= paddr_i[10:8];
      replica_req_q.word  <= paddr_i[7:2];
      replica_req_q.wdata <= pwdata_i;
      replica_req_q.strb  <= pstrb_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replica_rdata_q <= '0;
    end else if (replica_pending_q && window_regs_replica_ack_i) begin
      replica_rdata_q <= replica_req_q.write ? '0 : window_regs_replica_rdata_i;
    end
  end

  always_comb begin
    regs_window_replica_o       = replica_req_q;
    regs_window_replica_o.valid = replica_pending_q;
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  logic         [ApbDataWidth-1:0] word_id;
  logic         [ApbDataWidth-1:0] word_queue_status;
  slot_config_t                    read_slot;

  assign word_id = {
    BlockId, BlockVersion, 5'd0, NeighborhoodEnable, DopplerRateEnable, SecondaryEnable
  };
  assign word_queue_status = {
    11'd0, records_regs_used_i, 7'd0, ingress_regs_running_i, 4'd0, records_regs_queued_i
  };
  assign read_slot = slots_q[addr_slot_index];

  always_comb begin
    read_data = '0;
    if (addr_replica) begin
      read_data = replica_rdata_q;
    end else if (addr_slot) begin
      case (addr_slot_reg)
        SlotLengthReg:  read_data = ApbDataWidth'(read_slot.code_length);
        SlotSecCodeReg: read_data = read_slot.sec_code;
        SlotSecCfgReg:  read_data = {5'd0, read_slot.sec_chip_length, 10'd0, read_slot.sec_length};
        default:        read_data = '0;
      endcase
    end else begin
      case (paddr_i)
        OffsetId:           read_data = word_id;
        OffsetStatus:       read_data = ApbDataWidth'(status_q);
        OffsetIrqEnable:    read_data = ApbDataWidth'(irq_enable_q);
        OffsetQueueStatus:  read_data = word_queue_status;
        OffsetSampleCount:  read_data = ingress_regs_count_i;
        OffsetJobTag:       read_data = word_tag;
        OffsetJobMode:      read_data = word_mode;
        OffsetJobDwell:     read_data = word_dwell;
        OffsetJobWindow:    read_data = word_window;
        OffsetJobCarrier:   read_data = staged_q.carrier_freq;
        OffsetJobRate:      read_data = word_rate;
        OffsetJobCodeRate:  read_data = staged_q.code_rate;
        OffsetJobThreshold: read_data = word_threshold;
        OffsetJobStart:     read_data = staged_q.start_time;
        default:            read_data = '0;
      endcase
    end
  end

  assign prdata_o = (rst_ni && apb_done && !apb_error && !pwrite_i) ? read_data : '0;

endmodule
