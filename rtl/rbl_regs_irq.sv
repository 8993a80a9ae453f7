// Soft reset and interrupts

module rbl_regs_irq
  import rbl_pkg::*;
  import rbl_regs_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  addr_t                address_i,
    input  logic                 write_ok_i,
    input  logic  [        31:0] write_data_i,
    input  logic                 drained_i,
    input  logic  [IrqWidth-1:0] irq_event_i,
    output logic                 drain_o,
    output logic                 clear_o,
    output logic  [IrqWidth-1:0] irq_status_o,
    output logic  [IrqWidth-1:0] irq_enable_o,
    output logic                 irq_o
);

  typedef enum logic [1:0] {
    SoftIdle,
    SoftDrain,
    SoftClear
  } soft_state_e;

  addr_t address;
  logic write_ok;
  logic [31:0] write_data;

  soft_state_e soft_state_q;
  soft_state_e soft_state_d;

  logic [IrqWidth-1:0] irq_set;
  logic [IrqWidth-1:0] irq_clear;
  logic [IrqWidth-1:0] irq_status_q;
  logic [IrqWidth-1:0] irq_enable_q;

  assign address = address_i;
  assign write_ok = write_ok_i;
  assign write_data = write_data_i;

  // Upper write data bits carry no field here
  logic unused_write_data;
  assign unused_write_data = ^write_data[31:IrqWidth];

  // Soft reset sequence
  always_comb begin
    soft_state_d = soft_state_q;
    unique case (soft_state_q)
      SoftIdle: begin
        if (write_ok && address == AddrCtrl && write_data[1]) begin
          soft_state_d = SoftDrain;
        end
      end
      SoftDrain: begin
        if (drained_i) begin
          soft_state_d = SoftClear;
        end
      end
      SoftClear: begin
        soft_state_d = SoftIdle;
      end
      default: begin
        soft_state_d = SoftIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_state_q <= SoftIdle;
    end else begin
      soft_state_q <= soft_state_d;
    end
  end

  assign drain_o = (soft_state_q != SoftIdle);
  assign clear_o = (soft_state_q == SoftClear);

  // Interrupt status and enable
  always_comb begin
    irq_set = irq_event_i;
    irq_set[IrqSoftResetDone] = clear_o;
    irq_clear = '0;
    if (write_ok && address == AddrIrqStatus) begin
      irq_clear = write_data[IrqWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (write_ok && address == AddrIrqEnable) begin
        irq_enable_q <= write_data[IrqWidth-1:0];
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  assign irq_status_o = irq_status_q;
  assign irq_enable_o = irq_enable_q;

  // Assertions
`ifndef SYNTHESIS
  a_clear_single_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_o |=> !clear_o);

  a_clear_inside_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_o |-> drain_o);

  a_clear_after_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(clear_o) |-> $past(drained_i));

  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_status_q & irq_enable_q));
`endif

endmodule
