// =============================================================================
// jj_status_read.sv
// Read-only status and counter registers of the core
// =============================================================================

module jj_status_read
  import jj_pkg::*;
(
    input  logic       [ApbAddrW-1:0]                word_addr,
    // events and the run flag are taken by the interrupt and rx_status logic
    // verilator lint_off UNUSEDSIGNAL
    input  jj_status_t                               status,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [NumPairs-1:0][GainCodeW-1:0] pga_gain,
    output logic                                     hit,
    output logic       [ApbDataW-1:0]                read_data
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam logic [ApbAddrW-1:0] AddrOvlFlags = 16'h0080;
  localparam logic [ApbAddrW-1:0] AddrOvlEvents = 16'h0084;
  localparam logic [ApbAddrW-1:0] AddrGainCode = 16'h0088;
  localparam logic [ApbAddrW-1:0] AddrPathBreaks = 16'h0090;
  localparam logic [ApbAddrW-1:0] AddrAdaptStatus = 16'h0094;
  localparam logic [ApbAddrW-1:0] AddrSeqStatus = 16'h0140;
  localparam logic [ApbAddrW-1:0] AddrSeqCount = 16'h0144;
  localparam logic [ApbAddrW-1:0] AddrLinkTime = 16'h0148;
  localparam logic [ApbAddrW-1:0] AddrTimingFreq = 16'h014C;
  localparam logic [ApbAddrW-1:0] AddrMse01 = 16'h0150;
  localparam logic [ApbAddrW-1:0] AddrMse23 = 16'h0154;
  localparam logic [ApbAddrW-1:0] AddrDeskewMap = 16'h0158;
  localparam logic [ApbAddrW-1:0] AddrDeskewSkew = 16'h015C;
  localparam logic [ApbAddrW-1:0] AddrMonStatus = 16'h0160;
  localparam logic [ApbAddrW-1:0] AddrMonEvents = 16'h0164;
  localparam logic [ApbAddrW-1:0] AddrMonAlarms = 16'h0168;
  localparam logic [ApbAddrW-1:0] AddrBinStatus = 16'h016C;
  localparam logic [ApbAddrW-1:0] AddrLineLevel = 16'h0170;
  localparam logic [ApbAddrW-1:0] AddrOvlMin = 16'h0174;
  localparam logic [ApbAddrW-1:0] AddrCorr01 = 16'h0178;
  localparam logic [ApbAddrW-1:0] AddrCorr23 = 16'h017C;
  localparam logic [ApbAddrW-1:0] AddrClassStatus = 16'h0188;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  always_comb begin
    hit       = 1'b1;
    read_data = '0;
    case (word_addr)
      AddrOvlFlags:   read_data[NumPairs-1:0] = status.ovl_flags;
      AddrOvlEvents:  read_data[CounterW-1:0] = status.ovl_events;
      AddrGainCode: begin
        for (int pair = 0; pair < NumPairs; pair++) begin
          read_data[8*pair+:GainCodeW] = pga_gain[pair];
        end
      end
      AddrPathBreaks: read_data[CounterW-1:0] = status.mon.path_breaks;
      AddrAdaptStatus: begin
        read_data[1:0] = status.adapt_stage;
        read_data[2]   = status.ref_locked;
      end
      AddrSeqStatus: begin
        read_data[SeqPhaseW-1:0] = status.seq_phase;
        read_data[3]             = status.loc_rcvr_ok;
        read_data[4]             = status.seq_fail;
        read_data[11:8]          = status.fail_code;
        read_data[23:16]         = status.attempts;
        read_data[24]            = status.seq_join;
        read_data[25]            = status.tx_ready;
      end
      AddrSeqCount: begin
        read_data[15:0]  = status.fail_count;
        read_data[31:16] = status.retrain_count;
      end
      AddrLinkTime:   read_data = status.link_time;
      AddrTimingFreq: begin
        read_data = {
          {(ApbDataW - TimingFreqW) {status.timing_freq[TimingFreqW-1]}}, status.timing_freq
        };
      end
      AddrMse01: begin
        read_data[15:0]  = status.mse[0];
        read_data[31:16] = status.mse[1];
      end
      AddrMse23: begin
        read_data[15:0]  = status.mse[2];
        read_data[31:16] = status.mse[3];
      end
      AddrDeskewMap: begin
        for (int pair = 0; pair < NumPairs; pair++) begin
          read_data[2*pair+:PairIdxW] = status.deskew_phys[pair];
          read_data[8+pair]           = status.deskew_invert[pair];
        end
        read_data[16]    = status.deskew_valid;
        read_data[19:18] = status.deskew_ref;
      end
      AddrDeskewSkew: begin
        for (int pair = 0; pair < NumPairs; pair++) begin
          read_data[4*pair+:SkewW] = status.deskew_skew[pair];
        end
      end
      AddrMonStatus: begin
        read_data[0]     = status.mon.imp_flag;
        read_data[1]     = status.mon.hold;
        read_data[2]     = status.mon.rearmed;
        read_data[3]     = status.mon.armed;
        read_data[4]     = status.mon.los;
        read_data[11:8]  = status.mon.mse_alarm;
        read_data[15:12] = status.mon.bad_windows;
      end
      AddrMonEvents: begin
        read_data[15:0]  = status.mon.impulses;
        read_data[31:16] = status.mon.prop_runs;
      end
      AddrMonAlarms: begin
        read_data[15:0]  = status.mon.link_fails;
        read_data[31:16] = status.mon.mse_alarms;
      end
      AddrBinStatus: begin
        for (int pair = 0; pair < NumPairs; pair++) begin
          read_data[4*pair+:BinW] = status.seq_bins[pair];
        end
      end
      AddrLineLevel: begin
        for (int pair = 0; pair < NumPairs; pair++) begin
          read_data[8*pair+:BinLevelW] = status.line_levels[pair];
        end
      end
      AddrOvlMin:     read_data[CounterW-1:0] = status.ovl_min_count;
      AddrCorr01: begin
        read_data[15:0]  = status.corr[0];
        read_data[31:16] = status.corr[1];
      end
      AddrCorr23: begin
        read_data[15:0]  = status.corr[2];
        read_data[31:16] = status.corr[3];
      end
      AddrClassStatus: begin
        for (int pair = 0; pair < NumPairs; pair++) begin
          read_data[4*pair+:EntryW] = status.seq_entries[pair];
        end
        read_data[16] = status.search_running;
      end
      default: begin
        hit = 1'b0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  always_comb begin
    unmapped_reads_zero : assert (hit || read_data == '0);
  end
`endif

endmodule
