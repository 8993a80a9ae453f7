// Behavioural AXI read memory with random stalls and error responses

module tb_axi_memory
  import rbl_pkg::*;
#(
    parameter int ReadBursts = 2
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t req_i,
    output axi_rsp_t rsp_o
);

  typedef struct {
    bit [31:0] addr;
    int beats;
  } burst_t;

  bit [31:0] memory[bit [31:0]];
  bit error_word[bit [31:0]];
  int ar_stall = 0;
  int r_stall = 0;
  int errors = 0;
  int bursts_total = 0;
  int beats_total = 0;
  int max_outstanding = 0;

  burst_t bursts[$];
  int beat_index = 0;

  // Print and count a protocol error
  function automatic void fail(string text);
    $display("%0t AXI memory: %s", $time, text);
    errors++;
  endfunction

  function automatic void write_words(bit [31:0] byte_address, bit [31:0] words[$]);
    foreach (words[i]) begin
      memory[(byte_address>>2)+i] = words[i];
    end
  endfunction

  function automatic void clear_errors();
    error_word.delete();
  endfunction

  function automatic int outstanding();
    return bursts.size();
  endfunction

  // Drive ready and data away from the sampling edge
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      rsp_o <= '0;
    end else begin
      rsp_o.ar_ready <= ($urandom_range(99) >= ar_stall);
      if (!(rsp_o.r_valid && !req_i.r_ready)) begin
        if (bursts.size() > 0 && $urandom_range(99) >= r_stall) begin
          bit [31:0] word_address;
          word_address = (bursts[0].addr >> 2) + beat_index;
          rsp_o.r_valid <= 1'b1;
          rsp_o.r.id <= '0;
          rsp_o.r.data <= memory.exists(word_address) ? memory[word_address] : 32'hDEAD_BEEF;
          rsp_o.r.resp <= error_word.exists(word_address) ? AxiRespSlvErr : AxiRespOkay;
          rsp_o.r.last <= (beat_index == bursts[0].beats - 1);
        end else begin
          rsp_o.r_valid <= 1'b0;
        end
      end
    end
  end

  // Accept addresses and retire beats
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      bursts.delete();
      beat_index = 0;
    end else begin
      if (req_i.aw_valid || req_i.w_valid || req_i.b_ready) begin
        fail("write channel driven");
      end
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        burst_t burst;
        burst.addr  = req_i.ar.addr;
        burst.beats = int'(req_i.ar.len) + 1;
        if (req_i.ar.size != 3'd2 || req_i.ar.burst != AxiBurstIncr || req_i.ar.id != '0) begin
          fail("bad AR attributes");
        end
        if (req_i.ar.lock || req_i.ar.cache != '0 || req_i.ar.prot != '0 || req_i.ar.qos != '0) begin
          fail("AR side fields not zero");
        end
        if (burst.beats > 16) begin
          fail("burst longer than 16 beats");
        end
        if ((burst.addr & 32'hFFF) + 4 * burst.beats > 4096) begin
          fail($sformatf("burst at %h crosses 4 KB", burst.addr));
        end
        if (burst.addr[1:0] != 2'b00) begin
          fail("unaligned burst");
        end
        bursts.push_back(burst);
        bursts_total++;
        if (bursts.size() > max_outstanding) begin
          max_outstanding = bursts.size();
        end
        if (bursts.size() > ReadBursts) begin
          fail("too many bursts outstanding");
        end
      end
      if (rsp_o.r_valid && req_i.r_ready) begin
        beats_total++;
        if (beat_index == bursts[0].beats - 1) begin
          void'(bursts.pop_front());
          beat_index = 0;
        end else begin
          beat_index++;
        end
      end
    end
  end

endmodule
