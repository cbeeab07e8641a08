// =============================================================================
// bba_replica_port.sv : replica RAM, arbitration and register access
// =============================================================================

module bba_replica_port
  import bba_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Running job chip fetch, first priority
    input  logic                        fetch_port_req_i,
    input  logic [ReplicaAddrWidth-1:0] fetch_port_addr_i,
    output logic                        port_fetch_grant_o,

    // Shadow preload, second priority
    input  logic                        preload_port_req_i,
    input  logic [ReplicaAddrWidth-1:0] preload_port_addr_i,
    output logic                        port_preload_grant_o,

    // Read data, one cycle after a granted read
    output logic [ReplicaWordWidth-1:0] port_window_rdata_o,

    // Register access from the sequencer
    input  replica_req_t                    sequencer_port_replica_i,
    output logic                            port_sequencer_ack_o,
    output logic         [ApbDataWidth-1:0] port_sequencer_rdata_o
);

  localparam int unsigned HalfCount = ReplicaWordWidth / ApbDataWidth;
  localparam int unsigned ByteWidth = 8;

  typedef enum logic [1:0] {
    AccessIdle    = 2'd0,
    AccessRead    = 2'd1,
    AccessCapture = 2'd2,
    AccessWrite   = 2'd3
  } access_state_e;

  access_state_e                                          access_state_q;
  access_state_e                                          access_state_d;
  logic                                                   access_ack_q;
  logic                                                   access_holdoff_q;
  logic          [    ApbDataWidth-1:0]                   access_rdata_q;
  logic          [       HalfCount-1:0][ApbDataWidth-1:0] access_merge_q;
  logic          [       HalfCount-1:0][ApbDataWidth-1:0] access_merge_d;
  logic          [    ApbDataWidth-1:0]                   access_old_half;
  logic                                                   access_half;
  logic          [ReplicaAddrWidth-1:0]                   access_addr_q;
  access_state_e                                          access_state_copy_q;
  logic                                                   access_req;
  logic                                                   access_req_copy;
  logic                                                   access_we_copy;
  logic                                                   access_grant;
  logic                                                   access_start;

  logic                                                   ram_enable_q;
  logic                                                   ram_req;
  logic                                                   ram_we;
  logic          [ReplicaAddrWidth-1:0]                   ram_addr;
  logic          [ReplicaWordWidth-1:0]                   ram_rdata;

  // ===========================================================================
  // Arbitration
  // ===========================================================================
  assign port_fetch_grant_o   = fetch_port_req_i;
  assign port_preload_grant_o = preload_port_req_i && !fetch_port_req_i;
  assign access_grant         = access_req && !fetch_port_req_i && !preload_port_req_i;

  // Every macro input but the enable term comes from flops without reset, so
  // a reset assertion can only take the enables low and leaves the address
  // and data where they are.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_enable_q <= 1'b0;
    end else begin
      ram_enable_q <= 1'b1;
    end
  end

  assign ram_req = ram_enable_q && (fetch_port_req_i || preload_port_req_i || access_req_copy);
  assign ram_we  = ram_enable_q && access_we_copy && !fetch_port_req_i && !preload_port_req_i;
  always_comb begin
    ram_addr = access_addr_q;
    if (fetch_port_req_i) begin
      ram_addr = fetch_port_addr_i;
    end else if (preload_port_req_i) begin
      ram_addr = preload_port_addr_i;
    end
  end

  bba_ram_sp #(
      .Depth(ReplicaDepth),
      .Width(ReplicaWordWidth)
  ) u_replica_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(access_merge_q),
      .rdata_o(ram_rdata)
  );

  assign port_window_rdata_o = ram_rdata;

  // ===========================================================================
  // Register access, read-modify-write of the 64-bit word
  // ===========================================================================
  assign access_half = sequencer_port_replica_i.word[0];
  assign access_req = (access_state_q == AccessRead) || (access_state_q == AccessWrite);
  assign access_req_copy = (access_state_copy_q == AccessRead)
                        || (access_state_copy_q == AccessWrite);
  assign access_we_copy = (access_state_copy_q == AccessWrite);

  // A request is held until one cycle after the ack, so the ack cycle and the
  // one after it never start a new access.
  assign access_start = sequencer_port_replica_i.valid && !access_ack_q && !access_holdoff_q;

  assign access_old_half = ram_rdata[ApbDataWidth*access_half+:ApbDataWidth];

  always_comb begin
    access_merge_d = ram_rdata;
    for (int unsigned byte_index = 0; byte_index < ApbStrbWidth; byte_index++) begin
      if (sequencer_port_replica_i.strb[byte_index]) begin
        access_merge_d[access_half][ByteWidth*byte_index+:ByteWidth] =
            sequencer_port_replica_i.wdata[ByteWidth*byte_index+:ByteWidth];
      end
    end
  end

  always_comb begin
    access_state_d = access_state_q;
    case (access_state_q)
      AccessIdle: begin
        if (access_start) begin
          access_state_d = AccessRead;
        end
      end
      AccessRead: begin
        if (access_grant) begin
          access_state_d = AccessCapture;
        end
      end
      AccessCapture: begin
        access_state_d = sequencer_port_replica_i.write ? AccessWrite : AccessIdle;
      end
      AccessWrite: begin
        if (access_grant) begin
          access_state_d = AccessIdle;
        end
      end
      default: access_state_d = AccessIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_state_q   <= AccessIdle;
      access_ack_q     <= 1'b0;
      access_holdoff_q <= 1'b0;
    end else begin
      access_state_q <= access_state_d;
      access_ack_q     <= ((access_state_q == AccessCapture) && !sequencer_port_replica_i.write)
                       || ((access_state_q == AccessWrite) && access_grant);
      access_holdoff_q <= access_ack_q;
    end
  end

  // The access state again and the word address drive the macro, so they have
  // no asynchronous reset, which could move the address while the enables
  // fall. The request holds slot and word from the start of an access to its
  // ack.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      access_state_copy_q <= AccessIdle;
    end else begin
      access_state_copy_q <= access_state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_start) begin
      access_addr_q <= {
        sequencer_port_replica_i.slot, sequencer_port_replica_i.word[ReplicaApbWordWidth-1:1]
      };
    end
  end

  // Writes return the old contents of the word
  always_ff @(posedge clk_i) begin
    if (access_state_q == AccessCapture) begin
      access_rdata_q <= access_old_half;
      access_merge_q <= access_merge_d;
    end
  end

  assign port_sequencer_ack_o   = access_ack_q;
  assign port_sequencer_rdata_o = access_rdata_q;

endmodule
