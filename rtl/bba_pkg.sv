// =============================================================================
// bba_pkg.sv : shared widths, formats and states
// =============================================================================

package bba_pkg;

  // ===========================================================================
  // Timing and input stream
  // ===========================================================================
  localparam int unsigned CyclesPerSample = 24;
  localparam int unsigned SampleWidth = 4;
  localparam int unsigned SampleCountWidth = 32;
  localparam int unsigned InputFifoDepth = 4;

  // ===========================================================================
  // Carrier NCO and mixer
  // ===========================================================================
  localparam int unsigned PhaseWidth = 32;
  localparam int unsigned FreqWidth = 32;
  localparam int unsigned FreqFracWidth = 24;
  localparam int unsigned RateWidth = 24;
  localparam int unsigned SineIndexWidth = 6;
  localparam int unsigned SineWidth = 7;
  localparam int unsigned MixShift = 4;
  localparam int unsigned MixWidth = 6;

  // ===========================================================================
  // Search geometry
  // ===========================================================================
  localparam int unsigned HypCount = 384;
  localparam int unsigned HypWidth = 9;
  localparam int unsigned LaneCount = 16;
  localparam int unsigned SlotCount = 24;
  localparam int unsigned SlotWidth = 5;
  localparam int unsigned MWidth = 9;
  localparam int unsigned MMin = 32;
  localparam int unsigned LMax = 32;
  localparam int unsigned PointWidth = 5;
  localparam int unsigned KWidth = 7;
  localparam int unsigned KMax = 64;
  localparam int unsigned SegmentWidth = 6;
  localparam int unsigned SegmentSamplesMax = 16368;

  // ===========================================================================
  // Code slots
  // ===========================================================================
  localparam int unsigned CodeSlotCount = 8;
  localparam int unsigned CodeSlotWidth = 3;
  localparam int unsigned ChipWidth = 11;
  localparam int unsigned CodeLengthMin = 127;
  localparam int unsigned CodeLengthMax = 2046;
  localparam int unsigned SecCodeMax = 32;
  localparam int unsigned SecLengthWidth = 6;
  localparam int unsigned SecIndexWidth = 5;
  localparam int unsigned CodeRateWidth = 32;
  localparam int unsigned ReplicaWordWidth = 64;
  localparam int unsigned ReplicaDepth = 256;
  localparam int unsigned ReplicaAddrWidth = 8;
  localparam int unsigned ReplicaApbWordWidth = 6;

  // ===========================================================================
  // Correlator, corner turn and FFT
  // ===========================================================================
  localparam int unsigned AccWidth = 15;
  localparam int unsigned DumpWidth = 12;
  localparam int unsigned DumpMax = 2047;
  localparam int unsigned ShiftWidth = 2;
  localparam int unsigned ExpWidth = 4;
  localparam int unsigned ExpMax = 11;
  localparam int unsigned FftWidth = 18;
  localparam int unsigned FftInShift = 5;
  localparam int unsigned TwiddleWidth = 18;
  localparam int unsigned TwiddleFracWidth = 16;
  localparam int unsigned BufferCount = 2;

  // ===========================================================================
  // Power, map and detector
  // ===========================================================================
  localparam int unsigned PowerInWidth = 16;
  localparam int unsigned PowerWidth = 32;
  localparam int unsigned ContribShift = 13;
  localparam int unsigned ContribWidth = 18;
  localparam int unsigned CellWidth = 24;
  localparam int unsigned SumWidth = 38;
  localparam int unsigned CrossWidth = 14;
  localparam int unsigned ThresholdWidth = 24;
  localparam int unsigned NeighborCount = 9;

  // ===========================================================================
  // Jobs, records and reports
  // ===========================================================================
  localparam int unsigned JobTagWidth = 16;
  localparam int unsigned RecordCount = 16;
  localparam int unsigned RecordWidth = 4;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned SeqWidth = 8;
  localparam int unsigned BeatWidth = 64;
  localparam int unsigned BeatCountWidth = 8;
  localparam int unsigned ReportBeatsFull = 10;
  localparam int unsigned ReportBeatsShort = 5;
  localparam int unsigned ResultFifoDepth = 32;
  localparam logic [15:0] ReportStartCode = 16'hBBAC;
  localparam logic [15:0] BlockId = 16'hBBA0;
  localparam logic [7:0] BlockVersion = 8'h10;  // release 1.0

  // ===========================================================================
  // APB
  // ===========================================================================
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned ApbStrbWidth = 4;

  // ===========================================================================
  // Enumerations
  // ===========================================================================
  typedef enum logic [1:0] {
    StatusDone    = 2'd0,
    StatusAborted = 2'd1,
    StatusLate    = 2'd2,
    StatusOverrun = 2'd3
  } report_status_e;

  typedef enum logic [1:0] {
    BufferFree  = 2'd0,
    BufferWrite = 2'd1,
    BufferRead  = 2'd2
  } buffer_state_e;

  typedef enum logic [1:0] {
    RecordFree     = 2'd0,
    RecordQueued   = 2'd1,
    RecordRunning  = 2'd2,
    RecordFinished = 2'd3
  } record_state_e;

  // ===========================================================================
  // Job descriptor
  // ===========================================================================
  typedef struct packed {
    logic [JobTagWidth-1:0]      tag;
    logic [CodeSlotWidth-1:0]    slot;
    logic                        immediate;
    logic                        sec_wipe;
    logic                        l32;
    logic [MWidth-1:0]           m;
    logic [KWidth-1:0]           k;
    logic [ChipWidth-1:0]        chip;
    logic                        half;
    logic [ChipWidth-1:0]        sec_pos;
    logic [SecIndexWidth-1:0]    sec_index;
    logic signed [FreqWidth-1:0] carrier_freq;
    logic signed [RateWidth-1:0] doppler_rate;
    logic [CodeRateWidth-1:0]    code_rate;
    logic [ThresholdWidth-1:0]   threshold;
    logic [SampleCountWidth-1:0] start_time;
  } job_desc_t;

  // Code slot settings
  typedef struct packed {
    logic [ChipWidth-1:0]      code_length;
    logic [SecCodeMax-1:0]     sec_code;
    logic [SecLengthWidth-1:0] sec_length;
    logic [ChipWidth-1:0]      sec_chip_length;
  } slot_config_t;

  // Window start, hypothesis 0 at a job's first sample
  typedef struct packed {
    logic [CodeSlotWidth-1:0] slot;
    logic [ChipWidth-1:0]     chip;
    logic                     half;
    logic [ChipWidth-1:0]     sec_pos;
    logic [SecIndexWidth-1:0] sec_index;
    logic [CodeRateWidth-1:0] code_rate;
  } window_start_t;

  // ===========================================================================
  // Sequencer to ingress and code window: queue head
  // ===========================================================================
  typedef struct packed {
    logic                   valid;
    logic [RecordWidth-1:0] record;
    job_desc_t              desc;
  } queue_head_t;

  // Ingress to sequencer: job events, one per sample at most
  typedef struct packed {
    logic                        start;
    logic                        late;
    logic                        last;
    logic                        stopped;
    logic [RecordWidth-1:0]      record;
    logic [SampleCountWidth-1:0] sample_index;
  } job_event_t;

  // Sequencer to ingress: end the job taking samples
  typedef struct packed {
    logic                   valid;
    logic [RecordWidth-1:0] record;
  } job_stop_t;

  // Sequencer to corner turn and detector: drop every trace of a job
  typedef struct packed {
    logic                   valid;
    logic [RecordWidth-1:0] record;
  } job_flush_t;

  // ===========================================================================
  // Ingress to correlator and code window: one sweep cycle
  // ===========================================================================
  typedef struct packed {
    logic                       valid;
    logic [SlotWidth-1:0]       slot;
    logic signed [MixWidth-1:0] i;
    logic signed [MixWidth-1:0] q;
    logic [RecordWidth-1:0]     record;
    logic                       job_first;
    logic                       job_last;
    logic                       dump_first;
    logic                       dump_last;
    logic [PointWidth-1:0]      dump;
    logic [SegmentWidth-1:0]    segment;
    logic                       segment_last;
    logic                       l32;
    logic [ShiftWidth-1:0]      shift;
    logic                       sec_wipe;
  } sweep_t;

  // Ingress to code window: the swap terms again, from flops without reset
  typedef struct packed {
    logic                   sweep_valid;
    logic [SlotWidth-1:0]   sweep_slot;
    logic                   sweep_job_first;
    logic                   event_start;
    logic [RecordWidth-1:0] event_record;
  } swap_copy_t;

  // Code window to correlator, one cycle behind the sweep cycle it serves
  typedef struct packed {
    logic [LaneCount-1:0] code;
    logic [LaneCount-1:0] sec;
  } code_bits_t;

  // ===========================================================================
  // Correlator to corner turn: one dump cycle (16 hypotheses)
  // ===========================================================================
  typedef struct packed {
    logic signed [DumpWidth-1:0] i;
    logic signed [DumpWidth-1:0] q;
  } dump_value_t;

  typedef struct packed {
    logic                        valid;
    logic [SlotWidth-1:0]        slot;
    dump_value_t [LaneCount-1:0] lane;
    logic [RecordWidth-1:0]      record;
    logic [PointWidth-1:0]       dump;
    logic [SegmentWidth-1:0]     segment;
    logic                        segment_last;
    logic                        l32;
  } dump_t;

  // ===========================================================================
  // Frame tag, carried from the frame reader to the map
  // ===========================================================================
  typedef struct packed {
    logic [RecordWidth-1:0] record;
    logic [HypWidth-1:0]    hyp;
    logic [PointWidth-1:0]  point;
    logic [ExpWidth-1:0]    exponent;
    logic [ExpWidth-1:0]    dwell_scale;
    logic                   l32;
    logic                   frame_first;
    logic                   frame_last;
    logic                   segment_first;
    logic                   segment_last;
  } frame_tag_t;

  // Frame reader to FFT
  typedef struct packed {
    logic                        valid;
    logic signed [DumpWidth-1:0] i;
    logic signed [DumpWidth-1:0] q;
    frame_tag_t                  tag;
  } point_t;

  // FFT to power, tag.point is the output position
  typedef struct packed {
    logic                       valid;
    logic signed [FftWidth-1:0] i;
    logic signed [FftWidth-1:0] q;
    frame_tag_t                 tag;
  } spectrum_t;

  // Power to accumulator, first check point
  typedef struct packed {
    logic                    valid;
    logic [ContribWidth-1:0] contrib;
    frame_tag_t              tag;
  } power_cell_t;

  // Final pass, second check point
  typedef struct packed {
    logic                   valid;
    logic [RecordWidth-1:0] record;
    logic [HypWidth-1:0]    hyp;
    logic [PointWidth-1:0]  position;
    logic [CellWidth-1:0]   value;
  } final_cell_t;

  // ===========================================================================
  // Detector result, held in the report register
  // ===========================================================================
  typedef struct packed {
    logic [HypWidth-1:0]   hyp;
    logic [PointWidth-1:0] bin;
    logic [CellWidth-1:0]  value;
  } peak_t;

  typedef struct packed {
    logic [RecordWidth-1:0]                  record;
    logic                                    detect;
    logic [ExpWidth-1:0]                     dwell_scale;
    logic [CrossWidth-1:0]                   crossings;
    peak_t                                   peak;
    peak_t                                   second;
    logic [SumWidth-1:0]                     sum;
    logic [CellWidth-1:0]                    floor_value;
    logic [NeighborCount-1:0][CellWidth-1:0] neighbor;
  } detector_result_t;

  // ===========================================================================
  // Replica RAM access from APB
  // ===========================================================================
  typedef struct packed {
    logic                           valid;
    logic                           write;
    logic [CodeSlotWidth-1:0]       slot;
    logic [ReplicaApbWordWidth-1:0] word;
    logic [ApbDataWidth-1:0]        wdata;
    logic [ApbStrbWidth-1:0]        strb;
  } replica_req_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic [ShiftWidth-1:0] dump_shift(input logic [MWidth-1:0] m);
    if (m > 9'd256) return 2'd3;
    if (m > 9'd128) return 2'd2;
    if (m > 9'd64) return 2'd1;
    return 2'd0;
  endfunction

  function automatic logic [PointWidth-1:0] bit_reverse(input logic [PointWidth-1:0] position,
                                                        input logic l32);
    logic [PointWidth-1:0] reversed;
    for (int unsigned bit_index = 0; bit_index < PointWidth; bit_index++) begin
      reversed[bit_index] = position[PointWidth-1-bit_index];
    end
    return l32 ? reversed : {1'b0, reversed[PointWidth-1:1]};
  endfunction

endpackage
