// Register access decode and read data

module rbl_regs_access
  import rbl_pkg::*;
  import rbl_regs_pkg::*;
#(
    parameter type apb_req_t = rbl_pkg::apb_req_t,
    parameter type apb_rsp_t = rbl_pkg::apb_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  apb_req_t                        apb_req_i,
    output apb_rsp_t                        apb_rsp_o,
    input  reg2hw_t                         reg2hw_i,
    input  hw2reg_t                         hw2reg_i,
    input  logic      [     TickWidth-33:0] time_high_i,
    input  logic      [       IrqWidth-1:0] irq_status_i,
    input  logic      [       IrqWidth-1:0] irq_enable_i,
    output addr_t                           address_o,
    output logic                            read_access_o,
    output logic                            write_ok_o,
    output logic      [               31:0] write_data_o,
    output logic                            error_o,
    output logic                            ring_hit_o,
    output logic      [RingSelectWidth-1:0] ring_select_o,
    output ring_reg_e                       ring_reg_o
);

  localparam logic [31:0] BlockId = 32'h5242_4C01;

  addr_t address;
  logic active_q;
  logic access;
  logic read_access;
  logic write_access;
  logic full_strobe;
  logic [31:0] write_data;

  logic mapped;
  logic writable;
  logic refused;
  logic error;
  logic write_ok;
  logic [31:0] read_data;

  logic ring_page;
  logic [RingSelectWidth-1:0] ring_select;
  ring_reg_e ring_reg;
  logic ring_hit;

  // Write-only fields and pulses are not read back
  logic unused_fields;
  assign unused_fields = ^{apb_req_i.pprot, reg2hw_i.clear, reg2hw_i.timebase[TickWidth-1:32],
                           reg2hw_i.cond_select_write, reg2hw_i.cond_coef_data,
                           reg2hw_i.cond_coef_write, reg2hw_i.cond_commit,
                           reg2hw_i.model_address[1:0], reg2hw_i.model_load, reg2hw_i.ring_base,
                           reg2hw_i.ring_drops_clear, reg2hw_i.ring_failed_clear,
                           reg2hw_i.ring_error_clear, reg2hw_i.snippet_request,
                           hw2reg_i.drained, hw2reg_i.irq_event};

  // Decode the access phase
  assign address = apb_req_i.paddr;
  assign access = active_q & apb_req_i.psel & apb_req_i.penable;

  // Hold the port off until the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end
  assign read_access = access & !apb_req_i.pwrite;
  assign write_access = access & apb_req_i.pwrite;
  assign full_strobe = (apb_req_i.pstrb == 4'hF);
  assign write_data = apb_req_i.pwdata;

  assign ring_page = (address[AddrWidth-1:8] == RingPage) && (address[1:0] == 2'b00);
  assign ring_select = address[6:5];
  assign ring_reg = ring_reg_e'(address[4:2]);
  assign ring_hit = ring_page && (address[7] == 1'b0) && (32'(ring_select) < NumRings);

  // Select read data, access type and refusals
  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    writable = 1'b1;
    refused = 1'b0;

    unique case (address)
      AddrId: begin
        read_data = BlockId;
        writable  = 1'b0;
      end
      AddrCtrl: begin
        read_data[0] = reg2hw_i.run;
        read_data[1] = reg2hw_i.drain;
      end
      AddrStatus: begin
        read_data[0] = reg2hw_i.drain;
        read_data[1] = hw2reg_i.cond_commit_pending;
        read_data[2] = hw2reg_i.model_loading;
        read_data[3] = hw2reg_i.model_pending;
        read_data[4] = hw2reg_i.model_valid;
        read_data[5] = hw2reg_i.model_bank;
        writable = 1'b0;
      end
      AddrTimeLo: begin
        read_data = reg2hw_i.timebase[31:0];
        writable  = 1'b0;
      end
      AddrTimeHi: begin
        read_data[TickWidth-33:0] = time_high_i;
        writable = 1'b0;
      end
      AddrIrqStatus: begin
        read_data[IrqWidth-1:0] = irq_status_i;
      end
      AddrIrqEnable: begin
        read_data[IrqWidth-1:0] = irq_enable_i;
      end
      AddrBeatCount: begin
        read_data = hw2reg_i.beat_count;
        writable  = 1'b0;
      end
      AddrSlotOverflow: begin
        read_data[15:0] = hw2reg_i.slot_overflow_count;
        writable = 1'b0;
      end
      AddrSearchBack: begin
        read_data[15:0] = hw2reg_i.search_back_count;
        writable = 1'b0;
      end
      AddrSearchBackDrop: begin
        read_data[15:0] = hw2reg_i.search_back_drop_count;
        writable = 1'b0;
      end
      AddrCondSelect: begin
        read_data[6:0] = reg2hw_i.cond_select & 7'h77;
        refused = hw2reg_i.cond_commit_pending;
      end
      AddrCondCommit: begin
        refused = hw2reg_i.cond_commit_pending;
      end
      AddrCondCoefIndex: begin
        read_data[7:0] = reg2hw_i.cond_coef_index;
      end
      AddrCondCoefData: begin
        read_data = hw2reg_i.cond_coef_data;
        refused   = hw2reg_i.cond_commit_pending;
      end
      AddrBeatShift: begin
        read_data[3:0] = reg2hw_i.beat_shift;
      end
      AddrLeadOffDebounce: begin
        read_data[7:0] = reg2hw_i.lead_off_debounce;
      end
      AddrRunLimit: begin
        read_data[15:0] = reg2hw_i.run_limit;
      end
      AddrFlatThreshold: begin
        read_data[23:0] = reg2hw_i.flat_threshold;
      end
      AddrNoiseThreshold: begin
        read_data = reg2hw_i.noise_threshold;
      end
      AddrQuality: begin
        read_data[4*NumLeads-1:0] = hw2reg_i.quality;
        writable = 1'b0;
      end
      AddrLeadRestores: begin
        read_data[8*NumLeads-1:0] = hw2reg_i.lead_restore_count;
        writable = 1'b0;
      end
      AddrRsyncDelay: begin
        read_data[5:0] = reg2hw_i.rsync_delay;
      end
      AddrRsyncWidth: begin
        read_data[7:0] = reg2hw_i.rsync_width;
      end
      AddrRefractory: begin
        read_data[11:0] = reg2hw_i.refractory;
      end
      AddrPause: begin
        read_data[11:0] = reg2hw_i.pause;
      end
      AddrLeadEnable: begin
        read_data[NumLeads-1:0] = reg2hw_i.lead_enable;
      end
      AddrRsyncPolarity: begin
        read_data[2*NumLeads-1:0] = reg2hw_i.rsync_polarity;
      end
      AddrLearnTicks: begin
        read_data[11:0] = reg2hw_i.learn_ticks;
      end
      AddrRsyncLate: begin
        read_data[15:0] = hw2reg_i.rsync_late_count;
        writable = 1'b0;
      end
      AddrPreFiducial: begin
        read_data[7:0] = reg2hw_i.pre_fiducial;
      end
      AddrJoinQuiet: begin
        read_data[7:0] = reg2hw_i.join_quiet;
      end
      AddrLeadJoined: begin
        read_data[NumLeads-1:0] = hw2reg_i.lead_joined;
        writable = 1'b0;
      end
      AddrModelAddr: begin
        read_data[31:2] = reg2hw_i.model_address[31:2];
      end
      AddrModelLoad: begin
        refused = hw2reg_i.model_loading | (reg2hw_i.drain & write_data[0]);
      end
      AddrModelStatus: begin
        read_data[0] = hw2reg_i.model_loading;
        read_data[1] = hw2reg_i.model_pending;
        read_data[2] = hw2reg_i.model_valid;
        read_data[3] = hw2reg_i.model_bank;
        read_data[11:8] = hw2reg_i.model_reason;
        read_data[31:16] = hw2reg_i.model_version;
        writable = 1'b0;
      end
      AddrModelPending: begin
        read_data[15:0] = hw2reg_i.model_pending_version;
        writable = 1'b0;
      end
      AddrWriteBursts: begin
        read_data[3:0] = reg2hw_i.write_bursts;
      end
      AddrPacerCtrl: begin
        read_data[0] = reg2hw_i.pacer_enable;
      end
      AddrPacerSlope: begin
        read_data[15:0] = reg2hw_i.pacer_slope;
      end
      AddrPacerWidth: begin
        read_data[7:0]  = reg2hw_i.pacer_width_min;
        read_data[15:8] = reg2hw_i.pacer_width_max;
      end
      AddrPacerBlank: begin
        read_data[7:0] = reg2hw_i.pacer_blank;
      end
      AddrPacerCount: begin
        read_data = hw2reg_i.pacer_count;
        writable  = 1'b0;
      end
      AddrEventEnable: begin
        read_data[NumEventKinds-1:0] = reg2hw_i.event_enable;
      end
      AddrHeartRateInterval: begin
        read_data[7:0] = reg2hw_i.heart_rate_interval;
      end
      AddrRunLength: begin
        read_data[7:0] = reg2hw_i.run_length;
      end
      AddrBigeminyLength: begin
        read_data[7:0] = reg2hw_i.bigeminy_length;
      end
      AddrHeartRate: begin
        read_data[15:0] = hw2reg_i.heart_rate;
        writable = 1'b0;
      end
      AddrEventDrops: begin
        read_data[15:0] = hw2reg_i.event_drop_count;
        writable = 1'b0;
      end
      AddrSnippetPolicy: begin
        read_data[NumClasses-1:0] = reg2hw_i.snippet_class_mask;
        read_data[15:8] = reg2hw_i.snippet_every;
      end
      AddrSnippetRequest: begin
      end
      AddrSnippetTruncated: begin
        read_data[15:0] = hw2reg_i.snippet_truncated_count;
        writable = 1'b0;
      end
      default: begin
        mapped = ring_hit;
        if (ring_hit) begin
          unique case (ring_reg)
            RingCtrl: begin
              read_data[0] = reg2hw_i.ring_enable[ring_select];
              read_data[1] = hw2reg_i.ring_busy[ring_select];
            end
            RingBase: begin
              read_data[31:2] = reg2hw_i.ring_base[ring_select][31:2];
              refused = reg2hw_i.ring_enable[ring_select] | hw2reg_i.ring_busy[ring_select];
            end
            RingSize: begin
              read_data[RingIndexWidth-1:0] = reg2hw_i.ring_size[ring_select];
              refused = reg2hw_i.ring_enable[ring_select] | hw2reg_i.ring_busy[ring_select];
            end
            RingHead: begin
              read_data[RingIndexWidth-1:0] = hw2reg_i.ring_head[ring_select];
              writable = 1'b0;
            end
            RingTail: begin
              read_data[RingIndexWidth-1:0] = reg2hw_i.ring_tail[ring_select];
              refused = (write_data[RingIndexWidth-1:0] >= reg2hw_i.ring_size[ring_select]);
            end
            RingDrops: begin
              read_data = hw2reg_i.ring_drops[ring_select];
            end
            RingFailed: begin
              read_data = hw2reg_i.ring_failed[ring_select];
            end
            RingError: begin
              read_data[31] = hw2reg_i.ring_error_valid[ring_select];
              read_data[RingIndexWidth-1:0] = hw2reg_i.ring_error_index[ring_select];
            end
            default: begin
              mapped = 1'b0;
            end
          endcase
        end
      end
    endcase
  end

  assign error = access & (!mapped | (apb_req_i.pwrite & (!writable | !full_strobe | refused)));
  assign write_ok = write_access & !error;

  // APB response
  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = access;
    apb_rsp_o.pslverr = error;
    apb_rsp_o.prdata = (read_access & !error) ? read_data : '0;
  end

  assign address_o = address;
  assign read_access_o = read_access;
  assign write_ok_o = write_ok;
  assign write_data_o = write_data;
  assign error_o = error;
  assign ring_hit_o = ring_hit;
  assign ring_select_o = ring_select;
  assign ring_reg_o = ring_reg;

  // Assertions
`ifndef SYNTHESIS
  a_ready_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable);

  a_error_only_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pslverr |-> apb_rsp_o.pready);

  a_no_load_in_soft_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg2hw_i.drain && write_access && address == AddrModelLoad && write_data[0] |-> error);
`endif

endmodule
