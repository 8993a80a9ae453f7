// Excision delay line RAMs

module rbl_excision_line
  import rbl_pkg::*;
#(
    localparam int unsigned Depth     = ExcisionDepth,
    localparam int unsigned AddrWidth = $clog2(Depth),
    localparam int unsigned WordWidth = CicWidth
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic        [AddrWidth-1:0] addr_i,
    input  logic                        slot_write_i,
    input  logic                        slot_read_i,
    input  logic        [          1:0] slot_lead_i,
    input  logic signed [WordWidth-1:0] slot_word_i,
    input  logic                        job_read_i,
    input  logic                        job_write_i,
    input  logic        [          1:0] job_lead_i,
    input  logic signed [WordWidth-1:0] job_word_i,
    input  logic                        loop_read_i,
    input  logic                        loop_write_i,
    input  logic        [          1:0] loop_lead_i,
    input  logic signed [WordWidth-1:0] loop_word_i,
    input  logic                        take_i,
    input  logic        [          1:0] take_lead_i,
    output logic signed [WordWidth-1:0] read_word_o
);

  typedef logic signed [WordWidth-1:0] word_t;
  typedef logic [1:0] lead_t;

  logic [NumLeads-1:0] ram_req;
  logic ram_we;
  word_t ram_wdata;
  word_t [NumLeads-1:0] ram_rdata;
  logic read_q;
  lead_t read_lead_q;

  // One access a cycle, on the RAM of its lead
  always_comb begin
    ram_req = '0;
    ram_we = 1'b0;
    ram_wdata = '0;
    if (slot_write_i) begin
      ram_req[slot_lead_i] = 1'b1;
      ram_we = 1'b1;
      ram_wdata = slot_word_i;
    end
    if (slot_read_i) begin
      ram_req[slot_lead_i] = 1'b1;
    end
    if (loop_read_i) begin
      ram_req[loop_lead_i] = 1'b1;
    end
    if (loop_write_i) begin
      ram_req[loop_lead_i] = 1'b1;
      ram_we = 1'b1;
      ram_wdata = loop_word_i;
    end
    if (job_read_i) begin
      ram_req[job_lead_i] = 1'b1;
    end
    if (job_write_i) begin
      ram_req[job_lead_i] = 1'b1;
      ram_we = 1'b1;
      ram_wdata = job_word_i;
    end
  end

  for (genvar lead = 0; lead < NumLeads; lead++) begin : g_lead
    rbl_ram_sp #(
        .Words(Depth),
        .Width(WordWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[lead]),
        .we_i   (ram_we),
        .addr_i (addr_i),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata[lead])
    );
  end

  // Keep the lead of the last access for its read data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_lead_q <= '0;
    end else begin
      read_q <= ram_req != '0 && !ram_we;
      for (int lead = 0; lead < NumLeads; lead++) begin
        if (ram_req[lead]) read_lead_q <= lead_t'(lead);
      end
    end
  end

  assign read_word_o = ram_rdata[read_lead_q];

  // Assertions
`ifndef SYNTHESIS
  logic [AddrWidth-1:0] read_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_addr_q <= '0;
    end else if (ram_req != '0 && !ram_we) begin
      read_addr_q <= addr_i;
    end
  end

  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {slot_write_i, slot_read_i, loop_read_i, loop_write_i, job_read_i, job_write_i}
  ));

  // Read data is taken only in the cycle after its read, and of the same lead and address
  a_read_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i |-> read_q && read_lead_q == take_lead_i && read_addr_q == addr_i);
`endif

endmodule
