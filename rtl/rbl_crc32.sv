// CRC-32 over little-endian words

module rbl_crc32 (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        start_i,
    input  logic        valid_i,
    input  logic [31:0] data_i,
    output logic [31:0] crc_o
);

  localparam logic [31:0] Polynomial = 32'hEDB8_8320;

  logic [31:0] state_q;

  // Fold one word in, byte 0 first and each byte from bit 0
  function automatic logic [31:0] fold(logic [31:0] state, logic [31:0] data);
    logic [31:0] value;
    value = state ^ data;
    for (int i = 0; i < 32; i++) begin
      value = value[0] ? ((value >> 1) ^ Polynomial) : (value >> 1);
    end
    return value;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '1;
    end else if (start_i) begin
      state_q <= '1;
    end else if (valid_i) begin
      state_q <= fold(state_q, data_i);
    end
  end

  assign crc_o = ~state_q;

endmodule
