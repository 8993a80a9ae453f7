// Roblin-ECG register file

module rbl_regs
  import rbl_pkg::*;
  import rbl_regs_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg,
    parameter type apb_req_t = rbl_pkg::apb_req_t,
    parameter type apb_rsp_t = rbl_pkg::apb_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    input  logic     tick_i,
    output reg2hw_t  reg2hw_o,
    input  hw2reg_t  hw2reg_i,
    output logic     irq_o
);

  addr_t address;
  logic read_access;
  logic write_ok;
  logic [31:0] write_data;
  logic error;

  logic ring_hit;
  logic [RingSelectWidth-1:0] ring_select;
  ring_reg_e ring_reg;

  reg2hw_t config_fields;
  tick_t timebase_q;
  logic [TickWidth-33:0] time_high_q;
  logic drain;
  logic clear;
  logic [IrqWidth-1:0] irq_status;
  logic [IrqWidth-1:0] irq_enable;

  logic [NumRings-1:0] ring_enable;
  logic [NumRings-1:0][31:2] ring_base;
  logic [NumRings-1:0][RingIndexWidth-1:0] ring_size;
  logic [NumRings-1:0][RingIndexWidth-1:0] ring_tail;
  logic [NumRings-1:0] ring_drops_clear;
  logic [NumRings-1:0] ring_failed_clear;
  logic [NumRings-1:0] ring_error_clear;

  // Access decode and read data
  rbl_regs_access #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_access (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o),
      .reg2hw_i     (reg2hw_o),
      .hw2reg_i     (hw2reg_i),
      .time_high_i  (time_high_q),
      .irq_status_i (irq_status),
      .irq_enable_i (irq_enable),
      .address_o    (address),
      .read_access_o(read_access),
      .write_ok_o   (write_ok),
      .write_data_o (write_data),
      .error_o      (error),
      .ring_hit_o   (ring_hit),
      .ring_select_o(ring_select),
      .ring_reg_o   (ring_reg)
  );

  // Timebase and its latched upper half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timebase_q  <= '0;
      time_high_q <= '0;
    end else begin
      if (tick_i) begin
        timebase_q <= timebase_q + 1'b1;
      end
      if (read_access && address == AddrTimeLo) begin
        time_high_q <= timebase_q[TickWidth-1:32];
      end
    end
  end

  // Soft reset and interrupts
  rbl_regs_irq u_irq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .address_i   (address),
      .write_ok_i  (write_ok),
      .write_data_i(write_data),
      .drained_i   (hw2reg_i.drained),
      .irq_event_i (hw2reg_i.irq_event),
      .drain_o     (drain),
      .clear_o     (clear),
      .irq_status_o(irq_status),
      .irq_enable_o(irq_enable),
      .irq_o       (irq_o)
  );

  // Control and unit configuration
  rbl_regs_config #(
      .Cfg(Cfg)
  ) u_config (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .address_i   (address),
      .write_ok_i  (write_ok),
      .write_data_i(write_data),
      .config_o    (config_fields)
  );

  // One register block per ring
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    logic ring_write;

    assign ring_write = write_ok && ring_hit && (32'(ring_select) == ring);

    rbl_regs_ring u_ring (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .write_i       (ring_write),
        .register_i    (ring_reg),
        .write_data_i  (write_data),
        .enable_o      (ring_enable[ring]),
        .base_o        (ring_base[ring]),
        .size_o        (ring_size[ring]),
        .tail_o        (ring_tail[ring]),
        .drops_clear_o (ring_drops_clear[ring]),
        .failed_clear_o(ring_failed_clear[ring]),
        .error_clear_o (ring_error_clear[ring])
    );
  end

  // Register fields to units
  always_comb begin
    reg2hw_o = config_fields;
    reg2hw_o.drain = drain;
    reg2hw_o.clear = clear;
    reg2hw_o.timebase = timebase_q;
    reg2hw_o.ring_enable = ring_enable;
    for (int ring = 0; ring < NumRings; ring++) begin
      reg2hw_o.ring_base[ring] = {ring_base[ring], 2'b00};
    end
    reg2hw_o.ring_size = ring_size;
    reg2hw_o.ring_tail = ring_tail;
    reg2hw_o.ring_drops_clear = ring_drops_clear;
    reg2hw_o.ring_failed_clear = ring_failed_clear;
    reg2hw_o.ring_error_clear = ring_error_clear;
  end

  // Assertions
`ifndef SYNTHESIS
  a_error_keeps_config :
  assert property (@(posedge clk_i) disable iff (!rst_ni) error |=> $stable(
      ring_base
  ) && $stable(
      ring_size
  ) && $stable(
      ring_tail
  ) && $stable(
      irq_enable
  ) && $stable(
      reg2hw_o.run
  ) && !reg2hw_o.cond_commit && !reg2hw_o.model_load);

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring_lock
    a_ring_locked_while_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_enable[ring] || hw2reg_i.ring_busy[ring] |=> $stable(
        ring_base[ring]
    ) && $stable(
        ring_size[ring]
    ));
  end

  a_timebase_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timebase_q == $past(
      timebase_q
  ) + TickWidth'($past(
      tick_i
  )));
`endif

endmodule
