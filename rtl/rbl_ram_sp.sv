// Single-port RAM wrapper

module rbl_ram_sp #(
    parameter int unsigned Words = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned Bits = Words * Width;

  // Small macro
  localparam int unsigned SmallWords = 128;
  localparam int unsigned SmallWidth = 64;
  localparam int unsigned SmallAddrWidth = 7;
  localparam int unsigned SmallMinBits = 1024;

  // Large macro tiles
  localparam int unsigned MacroWords = 2048;
  localparam int unsigned MacroWidth = 39;
  localparam int unsigned MacroAddrWidth = 11;
  localparam int unsigned MacroMinBits = 4096;
  localparam int unsigned Tiles = (Words + MacroWords - 1) / MacroWords;

  // Place an array that fits the small macro there once it holds more than SmallMinBits, because
  // flops take about 0.8 um2 a bit and the macro with its placement halo 530 um2. Tile an array
  // that does not fit it on the large macro past MacroMinBits, and keep the rest in flops.
  localparam bit UseSmall = (Words <= SmallWords) && (Width <= SmallWidth) && (Bits > SmallMinBits);
  localparam bit UseMacro = !UseSmall && (Bits > MacroMinBits);

  if (UseSmall) begin : g_small
    logic [SmallAddrWidth-1:0] small_addr;
    logic [SmallWidth-1:0] small_wdata;
    logic [SmallWidth-1:0] small_rdata;

    assign small_addr  = SmallAddrWidth'(addr_i);
    assign small_wdata = SmallWidth'(wdata_i);

    fakeram7_128x64 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(small_addr),
        .wd_in  (small_wdata),
        .rd_out (small_rdata)
    );

    assign rdata_o = Width'(small_rdata);
  end else if (UseMacro) begin : g_macro
    logic [Tiles-1:0][MacroWidth-1:0] tile_rdata;

    // Split the array into 2048-word tiles selected by the upper address bits
    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      logic tile_select;
      logic [MacroWidth-1:0] tile_wdata;

      if (Tiles > 1) begin : g_decode
        assign tile_select = (addr_i[AddrWidth-1:MacroAddrWidth] == tile);
      end else begin : g_single
        assign tile_select = 1'b1;
      end

      assign tile_wdata = MacroWidth'(wdata_i);

      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i & tile_select),
          .we_in  (we_i),
          .addr_in(addr_i[MacroAddrWidth-1:0]),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata[tile])
      );
    end

    // Remember which tile the last read addressed
    if (Tiles > 1) begin : g_read_mux
      logic [AddrWidth-MacroAddrWidth-1:0] read_tile_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          read_tile_q <= addr_i[AddrWidth-1:MacroAddrWidth];
        end
      end

      assign rdata_o = Width'(tile_rdata[read_tile_q]);
    end else begin : g_read_single
      assign rdata_o = Width'(tile_rdata[0]);
    end

    initial begin
      assert (Width <= MacroWidth)
      else $fatal(1, "rbl_ram_sp: width %0d exceeds the macro", Width);
      assert (Words % MacroWords == 0)
      else $fatal(1, "rbl_ram_sp: %0d words is not a whole number of macros", Words);
    end
  end else begin : g_flops
    logic [Width-1:0] memory_q[Words];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          memory_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= memory_q[addr_i];
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  property p_addr_in_range;
    @(posedge clk_i) req_i |-> (32'(addr_i) < Words);
  endproperty
  a_addr_in_range :
  assert property (p_addr_in_range);
`endif

endmodule
