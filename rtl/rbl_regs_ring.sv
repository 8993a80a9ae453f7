// Ring registers

module rbl_regs_ring
  import rbl_pkg::*;
  import rbl_regs_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           write_i,
    input  ring_reg_e                      register_i,
    input  logic      [              31:0] write_data_i,
    output logic                           enable_o,
    output logic      [              31:2] base_o,
    output logic      [RingIndexWidth-1:0] size_o,
    output logic      [RingIndexWidth-1:0] tail_o,
    output logic                           drops_clear_o,
    output logic                           failed_clear_o,
    output logic                           error_clear_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_o <= 1'b0;
      base_o <= '0;
      size_o <= '0;
      tail_o <= '0;
      drops_clear_o <= 1'b0;
      failed_clear_o <= 1'b0;
      error_clear_o <= 1'b0;
    end else begin
      drops_clear_o  <= write_i && (register_i == RingDrops);
      failed_clear_o <= write_i && (register_i == RingFailed);
      error_clear_o  <= write_i && (register_i == RingError) && write_data_i[31];

      if (write_i) begin
        unique case (register_i)
          RingCtrl: begin
            enable_o <= write_data_i[0];
            if (write_data_i[0] && !enable_o) begin
              tail_o <= '0;
            end
          end
          RingBase: base_o <= write_data_i[31:2];
          RingSize: size_o <= write_data_i[RingIndexWidth-1:0];
          RingTail: tail_o <= write_data_i[RingIndexWidth-1:0];
          default:  ;
        endcase
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_tail_below_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_i && register_i == RingTail |-> write_data_i[RingIndexWidth-1:0] < size_o);

  a_clears_follow_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drops_clear_o || failed_clear_o || error_clear_o |-> $past(
      write_i
  ));
`endif

endmodule
