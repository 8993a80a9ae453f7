// Register file testbench

`timescale 1ns / 1ps

module tb_regs;
  import rbl_pkg::*;

  localparam realtime ClockPeriod = 122ns;

  typedef enum int {
    AccessRo,
    AccessRw,
    AccessW1c,
    AccessWo
  } access_e;

  // Expected behaviour of one register, taken from the register map
  typedef struct {
    string name;
    logic [11:0] offset;
    access_e access;
    logic [31:0] reset;
    logic [31:0] mask;
    int unsigned low;
    int unsigned high;
    bit clamped;
  } reg_info_t;

  logic clk;
  logic rst_n;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic tick;
  reg2hw_t reg2hw;
  hw2reg_t hw2reg;
  logic irq;

  int errors;
  string test_name;

  rbl_regs #(
      .Cfg(DefaultCfg)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .tick_i   (tick),
      .reg2hw_o (reg2hw),
      .hw2reg_i (hw2reg),
      .irq_o    (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Report one mismatch
  task automatic check(string what, logic [63:0] got, logic [63:0] expected);
    if (got !== expected) begin
      errors++;
      $display("%t ERROR %s: got 0x%0h, expected 0x%0h", $time, what, got, expected);
    end
  endtask

  // Register map model
  reg_info_t map[$];

  function automatic void add(string name, logic [11:0] offset, access_e access, logic [31:0] reset,
                              logic [31:0] mask, int unsigned low = 0,
                              int unsigned high = 32'hFFFF_FFFF);
    reg_info_t info;
    info.name = name;
    info.offset = offset;
    info.access = access;
    info.reset = reset;
    info.mask = mask;
    info.low = low;
    info.high = high;
    info.clamped = (low != 0) || (high != 32'hFFFF_FFFF);
    map.push_back(info);
  endfunction

  function automatic void build_map();
    add("ID", 12'h000, AccessRo, 32'h5242_4C01, 32'h0);
    add("CTRL", 12'h004, AccessRw, 0, 32'h1);
    add("STATUS", 12'h008, AccessRo, 0, 32'h0);
    add("TIME_LO", 12'h010, AccessRo, 0, 32'h0);
    add("TIME_HI", 12'h014, AccessRo, 0, 32'h0);
    add("IRQ_STATUS", 12'h020, AccessW1c, 0, 32'h0);
    add("IRQ_ENABLE", 12'h024, AccessRw, 0, 32'hFFF);
    add("BEAT_COUNT", 12'h030, AccessRo, 0, 32'h0);
    add("SLOT_OVERFLOW", 12'h034, AccessRo, 0, 32'h0);
    add("SEARCH_BACK", 12'h038, AccessRo, 0, 32'h0);
    add("SEARCH_BACK_DROP", 12'h03C, AccessRo, 0, 32'h0);
    add("COND_SELECT", 12'h040, AccessRw, 32'h01, 32'h77);
    add("COND_COMMIT", 12'h044, AccessWo, 0, 32'h0);
    add("COND_COEF_INDEX", 12'h048, AccessRw, 0, 32'hFF);
    add("COND_COEF_DATA", 12'h04C, AccessRw, 0, 32'h0);
    add("BEAT_SHIFT", 12'h050, AccessRw, 8, 32'hF);
    add("LEAD_OFF_DEBOUNCE", 12'h060, AccessRw, 16, 32'hFF);
    add("RUN_LIMIT", 12'h064, AccessRw, 64, 32'hFFFF);
    add("FLAT_THRESHOLD", 12'h068, AccessRw, 32'h00_2000, 32'hFF_FFFF);
    add("NOISE_THRESHOLD", 12'h06C, AccessRw, 32'h0006_0000, 32'hFFFF_FFFF);
    add("QUALITY", 12'h070, AccessRo, 0, 32'h0);
    add("LEAD_RESTORES", 12'h074, AccessRo, 0, 32'h0);
    add("RSYNC_DELAY", 12'h080, AccessRw, 25, 32'h3F, 25, 25);
    add("RSYNC_WIDTH", 12'h084, AccessRw, 10, 32'hFF, 1, 191);
    add("REFRACTORY", 12'h088, AccessRw, 200, 32'hFFF, 198, 4095);
    add("PAUSE", 12'h08C, AccessRw, 2000, 32'hFFF, 400, 3000);
    add("LEAD_ENABLE", 12'h090, AccessRw, 7, 32'h7);
    add("RSYNC_POLARITY", 12'h094, AccessRw, 0, 32'h3F);
    add("LEARN_TICKS", 12'h098, AccessRw, 2560, 32'hFFF, 674);
    add("RSYNC_LATE", 12'h09C, AccessRo, 0, 32'h0);
    add("PRE_FIDUCIAL", 12'h0A0, AccessRw, 96, 32'hFF, 96, 128);
    add("JOIN_QUIET", 12'h0A4, AccessRw, 64, 32'hFF);
    add("LEAD_JOINED", 12'h0A8, AccessRo, 0, 32'h0);
    add("MODEL_ADDR", 12'h0C0, AccessRw, 0, 32'hFFFF_FFFC);
    add("MODEL_LOAD", 12'h0C4, AccessWo, 0, 32'h0);
    add("MODEL_STATUS", 12'h0C8, AccessRo, 0, 32'h0);
    add("MODEL_PENDING", 12'h0CC, AccessRo, 0, 32'h0);
    for (int ring = 0; ring < NumRings; ring++) begin
      logic [11:0] base;
      base = 12'h100 + 12'(32 * ring);
      add($sformatf("RING_CTRL%0d", ring), base + 12'h00, AccessRw, 0, 32'h1);
      add($sformatf("RING_BASE%0d", ring), base + 12'h04, AccessRw, 0, 32'hFFFF_FFFC);
      add($sformatf("RING_SIZE%0d", ring), base + 12'h08, AccessRw, 0, 32'hFFFF);
      add($sformatf("RING_HEAD%0d", ring), base + 12'h0C, AccessRo, 0, 32'h0);
      add($sformatf("RING_TAIL%0d", ring), base + 12'h10, AccessRw, 0, 32'hFFFF);
      add($sformatf("RING_DROPS%0d", ring), base + 12'h14, AccessRw, 0, 32'h0);
      add($sformatf("RING_FAILED%0d", ring), base + 12'h18, AccessRw, 0, 32'h0);
      add($sformatf("RING_ERROR%0d", ring), base + 12'h1C, AccessRw, 0, 32'h0);
    end
    add("WRITE_BURSTS", 12'h160, AccessRw, DefaultCfg.WriteBursts, 32'hF, 1,
        DefaultCfg.WriteBursts);
    add("PACER_CTRL", 12'h180, AccessRw, 1, 32'h1);
    add("PACER_SLOPE", 12'h184, AccessRw, 2200, 32'hFFFF);
    add("PACER_WIDTH", 12'h188, AccessRw, 32'h2402, 32'hFFFF);
    add("PACER_BLANK", 12'h18C, AccessRw, 24, 32'hFF, 1, 255);
    add("PACER_COUNT", 12'h190, AccessRo, 0, 32'h0);
    add("EVENT_ENABLE", 12'h1A0, AccessRw, 32'h1F, 32'h1F);
    add("HEART_RATE_INTERVAL", 12'h1A4, AccessRw, 60, 32'hFF, 1, 255);
    add("RUN_LENGTH", 12'h1A8, AccessRw, 3, 32'hFF, 2, 255);
    add("BIGEMINY_LENGTH", 12'h1AC, AccessRw, 6, 32'hFF, 4, 255);
    add("HEART_RATE", 12'h1B0, AccessRo, 0, 32'h0);
    add("EVENT_DROPS", 12'h1B4, AccessRo, 0, 32'h0);
    add("SNIPPET_POLICY", 12'h1C0, AccessRw, 0, 32'hFF1F);
    add("SNIPPET_REQUEST", 12'h1C4, AccessWo, 0, 32'h0);
    add("SNIPPET_TRUNCATED", 12'h1C8, AccessRo, 0, 32'h0);
  endfunction

  function automatic int find(logic [11:0] offset);
    foreach (map[index]) begin
      if (map[index].offset == offset) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic logic [11:0] offset_of(string name);
    foreach (map[index]) begin
      if (map[index].name == name) begin
        return map[index].offset;
      end
    end
    $fatal(1, "unknown register %s", name);
    return '0;
  endfunction

  // Value a clamped or masked field takes after a write
  function automatic logic [31:0] written_value(reg_info_t info, logic [31:0] data);
    logic [31:0] field;
    field = data & info.mask;

    // Clamp the two pulse-width fields on their own
    if (info.name == "PACER_WIDTH") begin
      if (field[7:0] < 8'd1) field[7:0] = 8'd1;
      if (field[15:8] > 8'd40) field[15:8] = 8'd40;
    end
    if (info.clamped) begin
      if (field < info.low) field = info.low;
      if (field > info.high) field = info.high;
    end
    return field;
  endfunction

  // APB driver: setup phase, then access phase sampled before the edge
  task automatic apb_access(logic [11:0] address, logic write, logic [31:0] data,
                            logic [3:0] strobe, output logic [31:0] read_data, output logic error);
    @(negedge clk);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr = address;
    apb_req.pwrite = write;
    apb_req.pwdata = write ? data : 32'h0;
    apb_req.pstrb = write ? strobe : 4'h0;
    apb_req.pprot = 3'($urandom);
    @(negedge clk);
    apb_req.penable = 1'b1;
    #1;
    if (apb_rsp.pready !== 1'b1) begin
      errors++;
      $display("%t ERROR access to 0x%03h did not complete in its access phase", $time, address);
    end
    read_data = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    @(posedge clk);
    #1;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] address, logic [31:0] data, logic expect_error = 1'b0,
                           logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    logic error;
    apb_access(address, 1'b1, data, strobe, unused, error);
    check($sformatf("pslverr of write 0x%08h to 0x%03h", data, address), error, expect_error);
  endtask

  task automatic apb_read(logic [11:0] address, output logic [31:0] data);
    logic error;
    apb_access(address, 1'b0, 32'h0, 4'h0, data, error);
    check($sformatf("pslverr of read of 0x%03h", address), error, 1'b0);
  endtask

  task automatic expect_read(string name, logic [31:0] expected);
    logic [31:0] data;
    apb_read(offset_of(name), data);
    check($sformatf("read of %s", name), data, expected);
  endtask

  // Single-cycle pulse counters
  int pulse_select;
  int pulse_coef;
  int pulse_commit;
  int pulse_load;
  int pulse_drops  [NumRings];
  int pulse_failed [NumRings];
  int pulse_error  [NumRings];
  int pulse_clear;

  always @(posedge clk) begin
    if (rst_n) begin
      pulse_select += int'(reg2hw.cond_select_write);
      pulse_coef += int'(reg2hw.cond_coef_write);
      pulse_commit += int'(reg2hw.cond_commit);
      pulse_load += int'(reg2hw.model_load);
      pulse_clear += int'(reg2hw.clear);
      for (int ring = 0; ring < NumRings; ring++) begin
        pulse_drops[ring] += int'(reg2hw.ring_drops_clear[ring]);
        pulse_failed[ring] += int'(reg2hw.ring_failed_clear[ring]);
        pulse_error[ring] += int'(reg2hw.ring_error_clear[ring]);
      end
    end
  end

  task automatic clear_pulses();
    pulse_select = 0;
    pulse_coef   = 0;
    pulse_commit = 0;
    pulse_load   = 0;
    pulse_clear  = 0;
    foreach (pulse_drops[ring]) begin
      pulse_drops[ring]  = 0;
      pulse_failed[ring] = 0;
      pulse_error[ring]  = 0;
    end
  endtask

  // Reset with the request idle
  task automatic reset_dut();
    rst_n = 1'b0;
    apb_req = '0;
    tick = 1'b0;
    hw2reg = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    clear_pulses();
  endtask

  // Every register at its reset value
  task automatic test_reset_values();
    logic [31:0] data;
    $display("check reset values of %0d registers", map.size());
    apb_read(offset_of("TIME_HI"), data);
    check("TIME_HI before any TIME_LO read", data, 0);
    foreach (map[index]) begin
      apb_read(map[index].offset, data);
      check($sformatf("reset value of %s", map[index].name), data, map[index].reset);
    end
    check("reg2hw.rsync_delay", reg2hw.rsync_delay, RsyncDelayMin);
    check("reg2hw.pause", reg2hw.pause, 2000);
    check("reg2hw.learn_ticks", reg2hw.learn_ticks, 2560);
    check("reg2hw.join_quiet", reg2hw.join_quiet, 64);
    check("reg2hw.write_bursts", reg2hw.write_bursts, DefaultCfg.WriteBursts);
    check("reg2hw.lead_enable", reg2hw.lead_enable, 3'h7);
    check("reg2hw.cond_select", reg2hw.cond_select, 7'h01);
    check("reg2hw.drain", reg2hw.drain, 0);
    check("reg2hw.run", reg2hw.run, 0);
    check("irq_o", irq, 0);
  endtask

  // Read-write registers with random data, clamps and masks
  task automatic test_access();
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] expected[int];
    $display("write and read back every read-write register");
    foreach (map[index]) begin
      expected[index] = map[index].reset;
    end
    for (int round = 0; round < 8; round++) begin
      foreach (map[index]) begin
        reg_info_t info;
        info = map[index];
        if (info.access != AccessRw || info.mask == 0) continue;
        if (info.name.substr(0, 8) == "RING_TAIL") continue;
        if (info.name.substr(0, 8) == "RING_CTRL") continue;
        value = $urandom;
        if (info.clamped && round < 4) begin
          value = (round < 2) ? info.low + 32'(round) - 1 : info.high + 32'(round) - 2;
        end
        if (info.name == "CTRL") value[1] = 1'b0;
        apb_write(info.offset, value);
        expected[index] = written_value(info, value);
      end
      foreach (map[index]) begin
        if (map[index].access != AccessRw || map[index].mask == 0) continue;
        apb_read(map[index].offset, data);
        check($sformatf("read back of %s", map[index].name), data, expected[index]);
      end
    end

    // Check the unit outputs against the written values
    check("reg2hw.run", reg2hw.run, expected[find(12'h004)][0]);
    check("reg2hw.rsync_delay", reg2hw.rsync_delay, expected[find(12'h080)]);
    check("reg2hw.rsync_width", reg2hw.rsync_width, expected[find(12'h084)]);
    check("reg2hw.refractory", reg2hw.refractory, expected[find(12'h088)]);
    check("reg2hw.pause", reg2hw.pause, expected[find(12'h08C)]);
    check("reg2hw.pre_fiducial", reg2hw.pre_fiducial, expected[find(12'h0A0)]);
    check("reg2hw.learn_ticks", reg2hw.learn_ticks, expected[find(12'h098)]);
    check("reg2hw.join_quiet", reg2hw.join_quiet, expected[find(12'h0A4)]);
    check("reg2hw.model_address", reg2hw.model_address, expected[find(12'h0C0)]);
    check("reg2hw.write_bursts", reg2hw.write_bursts, expected[find(12'h160)]);
    check("reg2hw.flat_threshold", reg2hw.flat_threshold, expected[find(12'h068)]);
    check("reg2hw.noise_threshold", reg2hw.noise_threshold, expected[find(12'h06C)]);
    check("reg2hw.beat_shift", reg2hw.beat_shift, expected[find(12'h050)]);
    check("reg2hw.lead_off_debounce", reg2hw.lead_off_debounce, expected[find(12'h060)]);
    check("reg2hw.run_limit", reg2hw.run_limit, expected[find(12'h064)]);
    check("reg2hw.lead_enable", reg2hw.lead_enable, expected[find(12'h090)]);
    check("reg2hw.cond_coef_index", reg2hw.cond_coef_index, expected[find(12'h048)]);
    check("reg2hw.cond_select", reg2hw.cond_select, expected[find(12'h040)]);
    for (int ring = 0; ring < NumRings; ring++) begin
      check($sformatf("reg2hw.ring_base[%0d]", ring), reg2hw.ring_base[ring], expected[find(
            12'h104+12'(32*ring))]);
      check($sformatf("reg2hw.ring_size[%0d]", ring), reg2hw.ring_size[ring], expected[find(
            12'h108+12'(32*ring))]);
    end

    // Mirror hardware status into the read-only registers
    $display("check read-only registers against hw2reg");
    for (int round = 0; round < 4; round++) begin
      hw2reg_t status;
      status = '0;
      for (int word = 0; word < $bits(hw2reg_t) / 32 + 1; word++) begin
        status = (status << 32) | $bits(hw2reg_t)'($urandom);
      end
      status.irq_event = '0;
      status.drained = 1'b0;
      status.cond_commit_pending = 1'b0;
      status.model_loading = 1'b0;
      status.model_reason = load_reason_e'($urandom_range(0, 12));
      hw2reg = status;
      expect_read("STATUS", {
                  26'h0,
                  status.model_bank,
                  status.model_valid,
                  status.model_pending,
                  status.model_loading,
                  status.cond_commit_pending,
                  1'b0
                  });
      expect_read("BEAT_COUNT", status.beat_count);
      expect_read("SLOT_OVERFLOW", {16'h0, status.slot_overflow_count});
      expect_read("SEARCH_BACK", {16'h0, status.search_back_count});
      expect_read("SEARCH_BACK_DROP", {16'h0, status.search_back_drop_count});
      expect_read("COND_COEF_DATA", status.cond_coef_data);
      expect_read("QUALITY", {20'h0, status.quality});
      expect_read("LEAD_RESTORES", {8'h0, status.lead_restore_count});
      expect_read("RSYNC_LATE", {16'h0, status.rsync_late_count});
      expect_read("LEAD_JOINED", {29'h0, status.lead_joined});
      expect_read("MODEL_STATUS", {
                  status.model_version,
                  4'h0,
                  status.model_reason,
                  4'h0,
                  status.model_bank,
                  status.model_valid,
                  status.model_pending,
                  status.model_loading
                  });
      expect_read("MODEL_PENDING", {16'h0, status.model_pending_version});
      for (int ring = 0; ring < NumRings; ring++) begin
        expect_read($sformatf("RING_HEAD%0d", ring), {16'h0, status.ring_head[ring]});
        expect_read($sformatf("RING_DROPS%0d", ring), status.ring_drops[ring]);
        expect_read($sformatf("RING_FAILED%0d", ring), status.ring_failed[ring]);
        expect_read($sformatf("RING_ERROR%0d", ring), {
                    status.ring_error_valid[ring], 15'h0, status.ring_error_index[ring]});
      end
    end
    hw2reg = '0;
  endtask

  // Every access that must end with pslverr, and no change after it
  task automatic test_errors();
    logic [31:0] data;
    logic error;
    int unmapped;
    $display("sweep the whole address space for unmapped registers");
    for (int word = 0; word < 1024; word++) begin
      logic [11:0] address;
      int index;
      address = 12'(word * 4);
      index   = find(address);
      apb_access(address, 1'b0, 0, 0, data, error);
      check($sformatf("pslverr of read of 0x%03h", address), error, index < 0);
      if (index < 0) begin
        unmapped++;
        check($sformatf("read data of unmapped 0x%03h", address), data, 0);
        apb_write(address, $urandom, 1'b1);
      end
    end
    $display("%0d unmapped words refused", unmapped);

    // Misaligned addresses
    for (int round = 0; round < 32; round++) begin
      logic [11:0] address;
      address = {map[$urandom_range(0, map.size()-1)].offset[11:2], 2'($urandom_range(1, 3))};
      apb_access(address, 1'b0, 0, 0, data, error);
      check($sformatf("pslverr of misaligned read 0x%03h", address), error, 1);
      apb_write(address, $urandom, 1'b1);
    end

    // Writes to read-only registers
    $display("write every read-only register");
    foreach (map[index]) begin
      if (map[index].access == AccessRo) begin
        apb_write(map[index].offset, $urandom, 1'b1);
      end
    end
    test_reset_values();

    // Partial strobes leave the register unchanged
    $display("write with partial strobes");
    clear_pulses();
    foreach (map[index]) begin
      logic [3:0] strobe;
      if (map[index].access == AccessRo) continue;
      if (map[index].name == "CTRL") continue;
      do strobe = 4'($urandom); while (strobe == 4'hF);
      apb_write(map[index].offset, 32'hFFFF_FFFF, 1'b1, strobe);
    end
    apb_write(offset_of("CTRL"), 32'h3, 1'b1, 4'h1);
    repeat (2) @(posedge clk);
    test_reset_values();
    check("pulses after refused writes",
          pulse_select + pulse_coef + pulse_commit + pulse_load
          + pulse_drops.sum() + pulse_failed.sum() + pulse_error.sum(),
          0);

    // Conditioning writes while a commit is pending
    $display("conditioning writes while a commit is pending");
    apb_write(offset_of("COND_COEF_INDEX"), 32'h12);
    hw2reg.cond_commit_pending = 1'b1;
    apb_write(offset_of("COND_SELECT"), 32'h76, 1'b1);
    apb_write(offset_of("COND_COEF_DATA"), 32'h1234_5678, 1'b1);
    apb_write(offset_of("COND_COMMIT"), 32'h1, 1'b1);
    apb_write(offset_of("COND_COEF_INDEX"), 32'h34);
    expect_read("COND_SELECT", 32'h01);
    expect_read("COND_COEF_INDEX", 32'h34);
    check("commit pulses while pending", pulse_commit + pulse_select + pulse_coef, 0);
    hw2reg.cond_commit_pending = 1'b0;
    apb_write(offset_of("COND_SELECT"), 32'h76);
    expect_read("COND_SELECT", 32'h76);

    // Load start while loading
    $display("model load while a load runs");
    hw2reg.model_loading = 1'b1;
    apb_write(offset_of("MODEL_LOAD"), 32'h1, 1'b1);
    check("load pulses while loading", pulse_load, 0);
    hw2reg.model_loading = 1'b0;
    apb_write(offset_of("MODEL_LOAD"), 32'h1);
    repeat (2) @(posedge clk);
    check("load pulse", pulse_load, 1);

    // Locked ring fields and tail range
    $display("ring base and size lock, tail range");
    for (int ring = 0; ring < NumRings; ring++) begin
      apb_write(offset_of($sformatf("RING_SIZE%0d", ring)), 32'd10);
      apb_write(offset_of($sformatf("RING_BASE%0d", ring)), 32'h2000_0000);
      apb_write(offset_of($sformatf("RING_TAIL%0d", ring)), 32'd10, 1'b1);
      apb_write(offset_of($sformatf("RING_TAIL%0d", ring)), 32'hFFFF, 1'b1);
      apb_write(offset_of($sformatf("RING_TAIL%0d", ring)), 32'd9);
      expect_read($sformatf("RING_TAIL%0d", ring), 32'd9);
      apb_write(offset_of($sformatf("RING_CTRL%0d", ring)), 32'h1);
      check("tail set to 0 on enable", reg2hw.ring_tail[ring], 0);
      expect_read($sformatf("RING_TAIL%0d", ring), 32'd0);
      apb_write(offset_of($sformatf("RING_SIZE%0d", ring)), 32'd20, 1'b1);
      apb_write(offset_of($sformatf("RING_BASE%0d", ring)), 32'h3000_0000, 1'b1);
      expect_read($sformatf("RING_SIZE%0d", ring), 32'd10);
      expect_read($sformatf("RING_BASE%0d", ring), 32'h2000_0000);
      apb_write(offset_of($sformatf("RING_TAIL%0d", ring)), 32'd7);
      apb_write(offset_of($sformatf("RING_CTRL%0d", ring)), 32'h1);
      expect_read($sformatf("RING_TAIL%0d", ring), 32'd7);
      apb_write(offset_of($sformatf("RING_CTRL%0d", ring)), 32'h0);
      expect_read($sformatf("RING_TAIL%0d", ring), 32'd7);
      apb_write(offset_of($sformatf("RING_SIZE%0d", ring)), 32'd5);
      expect_read($sformatf("RING_SIZE%0d", ring), 32'd5);
      check("reg2hw.ring_size", reg2hw.ring_size[ring], 5);
    end
  endtask

  // Learning length, its clamp at both ends and a refused partial write
  task automatic test_learn_ticks();
    reg_info_t info;
    logic [31:0] cases[$];
    info = map[find(offset_of("LEARN_TICKS"))];
    $display("check LEARN_TICKS reset value");
    expect_read("LEARN_TICKS", 32'd2560);
    check("reg2hw.learn_ticks after reset", reg2hw.learn_ticks, 2560);

    // Write both sides of each clamp end and bits above the field
    $display("write LEARN_TICKS around the floor of %0d and the field top", info.low);
    cases = '{
        32'd1536,
        32'd0,
        32'd1,
        32'd512,
        32'd673,
        32'd674,
        32'd675,
        32'd4094,
        32'd4095,
        32'd4096,
        32'hFFFF_F1FF,
        32'h0000_F800,
        32'd2560
    };
    foreach (cases[index]) begin
      logic [31:0] expected;
      expected = cases[index] & info.mask;
      if (expected < info.low) expected = info.low;
      apb_write(info.offset, cases[index]);
      expect_read("LEARN_TICKS", expected);
      check($sformatf("reg2hw.learn_ticks after a write of 0x%08h", cases[index]),
            reg2hw.learn_ticks, expected);
    end

    // Refuse every strobe other than 4'hF and keep the value
    $display("write LEARN_TICKS with the 15 partial strobes");
    apb_write(info.offset, 32'd1024);
    for (int strobe = 0; strobe < 15; strobe++) begin
      apb_write(info.offset, 32'd3000, 1'b1, 4'(strobe));
      expect_read("LEARN_TICKS", 32'd1024);
      check($sformatf("reg2hw.learn_ticks after a write with strobe 0x%0h", strobe),
            reg2hw.learn_ticks, 1024);
    end

    // Return to the reset value on reset
    $display("reset and read LEARN_TICKS again");
    reset_dut();
    expect_read("LEARN_TICKS", 32'd2560);
    check("reg2hw.learn_ticks after a second reset", reg2hw.learn_ticks, 2560);
  endtask

  // Lead return registers: resets, refused writes, read-back, a read as the value changes and
  // the soft reset
  task automatic test_lead_return();
    logic [31:0] data;
    logic [31:0] cases[$];
    $display("lead return registers after reset");
    expect_read("JOIN_QUIET", 32'd64);
    expect_read("RSYNC_LATE", 32'd0);
    expect_read("LEAD_RESTORES", 32'd0);
    expect_read("LEAD_JOINED", 32'd0);
    check("reg2hw.join_quiet after reset", reg2hw.join_quiet, 64);

    $display("write the read-only ones");
    hw2reg.rsync_late_count = 16'hBEEF;
    hw2reg.lead_restore_count = {8'h03, 8'h80, 8'hFF};
    hw2reg.lead_joined = 3'b101;
    apb_write(offset_of("RSYNC_LATE"), 32'h0, 1'b1);
    apb_write(offset_of("LEAD_RESTORES"), 32'hFFFF_FFFF, 1'b1);
    apb_write(offset_of("LEAD_JOINED"), 32'h0, 1'b1);
    expect_read("RSYNC_LATE", 32'h0000_BEEF);
    expect_read("LEAD_RESTORES", 32'h0003_80FF);
    expect_read("LEAD_JOINED", 32'h5);
    expect_read("JOIN_QUIET", 32'd64);

    $display("write JOIN_QUIET and read it back");
    cases = '{32'd0, 32'd1, 32'd63, 32'd255, 32'h0000_01C0, 32'hFFFF_FF00, 32'hFFFF_FFFF, 32'd64};
    foreach (cases[index]) begin
      apb_write(offset_of("JOIN_QUIET"), cases[index]);
      expect_read("JOIN_QUIET", cases[index] & 32'hFF);
      check($sformatf("reg2hw.join_quiet after a write of 0x%08h", cases[index]), reg2hw.join_quiet,
            cases[index] & 32'hFF);
    end
    apb_write(offset_of("JOIN_QUIET"), 32'd10);
    for (int strobe = 0; strobe < 15; strobe++) begin
      apb_write(offset_of("JOIN_QUIET"), 32'd200, 1'b1, 4'(strobe));
    end
    expect_read("JOIN_QUIET", 32'd10);

    // A change at the edge that ends the access phase is seen by the next read only
    $display("read RSYNC_LATE as its value changes");
    hw2reg.rsync_late_count = 16'd7;
    @(negedge clk);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr = offset_of("RSYNC_LATE");
    apb_req.pwrite = 1'b0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #1;
    data = apb_rsp.prdata;
    check("pslverr of RSYNC_LATE", apb_rsp.pslverr, 0);
    @(posedge clk);
    hw2reg.rsync_late_count = 16'd8;
    #1;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    check("RSYNC_LATE read as it changes", data, 7);
    expect_read("RSYNC_LATE", 32'd8);

    // The units zero their counts in the cycle after the clear, JOIN_QUIET keeps its value
    $display("soft reset with the lead return registers set");
    hw2reg.lead_joined = 3'b111;
    apb_write(offset_of("CTRL"), 32'h2);
    @(negedge clk);
    hw2reg.drained = 1'b1;
    while (!reg2hw.clear) @(negedge clk);
    hw2reg.drained = 1'b0;
    @(posedge clk);
    #1;
    hw2reg.rsync_late_count = '0;
    hw2reg.lead_restore_count = '0;
    hw2reg.lead_joined = '0;
    @(negedge clk);
    read_join_quiet_now("the clear", 10);
    expect_read("RSYNC_LATE", 32'd0);
    expect_read("LEAD_RESTORES", 32'd0);
    expect_read("LEAD_JOINED", 32'd0);
    expect_read("JOIN_QUIET", 32'd10);

    $display("hard reset, then JOIN_QUIET in the first cycle after it");
    rst_n   = 1'b0;
    apb_req = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    read_join_quiet_now("reset", 64);
    check("reg2hw.join_quiet after reset", reg2hw.join_quiet, 64);
    clear_pulses();
  endtask

  // Read JOIN_QUIET with its setup phase in this cycle
  task automatic read_join_quiet_now(string after, logic [31:0] expected);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr = offset_of("JOIN_QUIET");
    apb_req.pwrite = 1'b0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #1;
    check($sformatf("pready of the first access after %s", after), apb_rsp.pready, 1);
    check($sformatf("JOIN_QUIET in the first access after %s", after), apb_rsp.prdata, expected);
    @(negedge clk);
    apb_req = '0;
  endtask

  // Let registered pulses reach the counters
  task automatic settle();
    repeat (2) @(posedge clk);
  endtask

  // Write pulses and ring clears
  task automatic test_pulses();
    $display("check single-cycle write pulses");
    clear_pulses();
    apb_write(offset_of("COND_SELECT"), 32'h25);
    settle();
    check("cond_select_write pulses", pulse_select, 1);
    check("cond_select", reg2hw.cond_select, 7'h25);
    apb_write(offset_of("COND_COEF_INDEX"), 32'h7);
    apb_write(offset_of("COND_COEF_DATA"), 32'hCAFE_F00D);
    settle();
    check("cond_coef_write pulses", pulse_coef, 1);
    check("cond_coef_data", reg2hw.cond_coef_data, 32'hCAFE_F00D);
    check("cond_coef_index", reg2hw.cond_coef_index, 7);
    apb_write(offset_of("COND_COMMIT"), 32'h0);
    settle();
    check("cond_commit pulses after a write of 0", pulse_commit, 0);
    apb_write(offset_of("COND_COMMIT"), 32'h1);
    settle();
    check("cond_commit pulses", pulse_commit, 1);
    expect_read("COND_COMMIT", 0);
    apb_write(offset_of("MODEL_LOAD"), 32'h0);
    apb_write(offset_of("MODEL_LOAD"), 32'h1);
    settle();
    check("model_load pulses", pulse_load, 1);
    expect_read("MODEL_LOAD", 0);
    for (int ring = 0; ring < NumRings; ring++) begin
      apb_write(offset_of($sformatf("RING_DROPS%0d", ring)), $urandom);
      apb_write(offset_of($sformatf("RING_FAILED%0d", ring)), $urandom);
      apb_write(offset_of($sformatf("RING_ERROR%0d", ring)), 32'h7FFF_FFFF);
      apb_write(offset_of($sformatf("RING_ERROR%0d", ring)), 32'h8000_0000);
      settle();
      check($sformatf("ring %0d drops clear pulses", ring), pulse_drops[ring], 1);
      check($sformatf("ring %0d failed clear pulses", ring), pulse_failed[ring], 1);
      check($sformatf("ring %0d error clear pulses", ring), pulse_error[ring], 1);
    end

    // Back-to-back writes produce one pulse each
    for (int round = 0; round < 5; round++) begin
      apb_write(offset_of("COND_SELECT"), 32'(round));
    end
    settle();
    check("back-to-back cond_select_write pulses", pulse_select, 6);
  endtask

  // Timebase from ticks, read across the carry into bit 32
  task automatic test_timebase();
    logic [31:0] low;
    logic [31:0] high;
    logic [47:0] model;
    logic error;
    $display("count ticks from reset");
    model = 0;
    for (int count = 0; count < 20; count++) begin
      @(negedge clk);
      tick = 1'b1;
      #1;
      check("timebase in the tick cycle", reg2hw.timebase, model);
      @(negedge clk);
      tick = 1'b0;
      model++;
    end
    expect_read("TIME_LO", model[31:0]);
    expect_read("TIME_HI", 0);

    // Force the counter just below the carry, then count ticks across it
    $display("force the timebase near the carry and tick across it");
    $assertoff;
    @(negedge clk);
    force dut.timebase_q = 48'h0000_FFFF_FFF0;
    @(negedge clk);
    release dut.timebase_q;
    @(negedge clk);
    $asserton;
    model = 48'h0000_FFFF_FFF0;
    check("forced timebase", reg2hw.timebase, model);
    for (int count = 0; count < 15; count++) begin
      @(negedge clk);
      tick = 1'b1;
      @(negedge clk);
      tick = 1'b0;
      model++;
    end
    expect_read("TIME_LO", model[31:0]);
    expect_read("TIME_HI", 0);

    // Read TIME_LO in the cycle the carry happens
    $display("read TIME_LO in the carry cycle");
    check("timebase before the carry", reg2hw.timebase, 48'h0000_FFFF_FFFF);
    @(negedge clk);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr = offset_of("TIME_LO");
    apb_req.pwrite = 1'b0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    tick = 1'b1;
    #1;
    low   = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    @(negedge clk);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    tick = 1'b0;
    model++;
    apb_read(offset_of("TIME_HI"), high);
    check("pslverr of TIME_LO", error, 0);
    check("timebase read in the carry cycle", {high[15:0], low}, 48'h0000_FFFF_FFFF);
    apb_read(offset_of("TIME_LO"), low);
    apb_read(offset_of("TIME_HI"), high);
    check("timebase read after the carry", {high[15:0], low}, model);
    check("timebase after the carry", reg2hw.timebase, 48'h0001_0000_0000);

    // TIME_HI holds its latch while the timebase moves on
    for (int count = 0; count < 3; count++) begin
      @(negedge clk);
      tick = 1'b1;
      @(negedge clk);
      tick = 1'b0;
      model++;
    end
    expect_read("TIME_HI", 1);
    apb_read(offset_of("TIME_LO"), low);
    check("TIME_LO after more ticks", low, model[31:0]);
  endtask

  // Interrupt status, enable and a same-cycle set and clear
  task automatic test_irq();
    logic [IrqWidth-1:0] model;
    logic [IrqWidth-1:0] enable;
    logic [31:0] data;
    logic error;
    $display("set interrupts from events and clear them");
    model  = '0;
    enable = IrqWidth'($urandom);
    apb_write(offset_of("IRQ_ENABLE"), {20'hFFFFF, enable});
    expect_read("IRQ_ENABLE", {20'h0, enable});
    for (int round = 0; round < 40; round++) begin
      logic [IrqWidth-1:0] event_bits;
      logic [IrqWidth-1:0] clear_bits;
      event_bits = IrqWidth'($urandom) & ~(IrqWidth'(1) << IrqSoftResetDone);
      clear_bits = IrqWidth'($urandom);
      if (round % 2 == 0) begin
        // Event pulse on its own
        @(negedge clk);
        hw2reg.irq_event = event_bits;
        @(negedge clk);
        hw2reg.irq_event = '0;
        model |= event_bits;
        #1;
        check("irq_o after an event", irq, |(model & enable));
      end else begin
        // Event pulse in the access phase of a W1C write
        @(negedge clk);
        apb_req.psel = 1'b1;
        apb_req.penable = 1'b0;
        apb_req.paddr = offset_of("IRQ_STATUS");
        apb_req.pwrite = 1'b1;
        apb_req.pwdata = {20'h0, clear_bits};
        apb_req.pstrb = 4'hF;
        @(negedge clk);
        apb_req.penable  = 1'b1;
        hw2reg.irq_event = event_bits;
        #1;
        error = apb_rsp.pslverr;
        @(negedge clk);
        apb_req.psel = 1'b0;
        apb_req.penable = 1'b0;
        hw2reg.irq_event = '0;
        check("pslverr of IRQ_STATUS write", error, 0);
        model = (model & ~clear_bits) | event_bits;
      end
      expect_read("IRQ_STATUS", {20'h0, model});
      check("irq_o", irq, |(model & enable));
    end
    apb_write(offset_of("IRQ_STATUS"), 32'hFFFF_FFFF);
    expect_read("IRQ_STATUS", 0);
    check("irq_o after clearing all", irq, 0);
    apb_read(offset_of("IRQ_STATUS"), data);
  endtask

  // Reset asserted in the access phase of a write
  task automatic test_reset_mid_access();
    logic [31:0] data;
    logic error;
    $display("assert reset in the access phase of a write");
    apb_write(offset_of("PAUSE"), 32'd1000);
    expect_read("PAUSE", 32'd1000);
    @(negedge clk);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr = offset_of("PAUSE");
    apb_req.pwrite = 1'b1;
    apb_req.pwdata = 32'd2500;
    apb_req.pstrb = 4'hF;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #10;
    rst_n = 1'b0;
    #1;
    check("pready while in reset", apb_rsp.pready, 0);
    for (int count = 0; count < 4; count++) begin
      @(posedge clk);
      #1;
      check("pready while in reset", apb_rsp.pready, 0);
    end
    @(negedge clk);
    apb_req = '0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    clear_pulses();

    // First access starts in the first cycle after reset
    $display("access in the first cycle after reset");
    @(negedge clk);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr = offset_of("PAUSE");
    apb_req.pwrite = 1'b0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #1;
    check("pready of the first access", apb_rsp.pready, 1);
    check("pslverr of the first access", apb_rsp.pslverr, 0);
    check("PAUSE after reset", apb_rsp.prdata, 2000);
    @(negedge clk);
    apb_req = '0;
    test_reset_values();
    apb_write(offset_of("PAUSE"), 32'd900);
    expect_read("PAUSE", 32'd900);
  endtask

  // Soft reset sequence with a late drained
  task automatic test_soft_reset();
    logic [31:0] data;
    int delay;
    int clear_cycle;
    int drained_cycle;
    $display("soft reset with drained delayed");
    apb_write(offset_of("IRQ_ENABLE"), 32'h400);
    apb_write(offset_of("PAUSE"), 32'd700);
    for (int round = 0; round < 4; round++) begin
      delay = (round == 0) ? 0 : $urandom_range(1, 40);
      clear_pulses();
      apb_write(offset_of("CTRL"), 32'h2);
      check("drain after the soft reset write", reg2hw.drain, 1);
      expect_read("STATUS", 32'h1);
      expect_read("CTRL", 32'h2);

      // A second request and a RUN change while busy
      apb_write(offset_of("CTRL"), 32'h3);
      expect_read("CTRL", 32'h3);
      check("run while busy", reg2hw.run, 1);

      // Keep drained low for a while
      for (int count = 0; count < delay; count++) begin
        @(negedge clk);
        check("drain while draining", reg2hw.drain, 1);
        check("clear while draining", reg2hw.clear, 0);
      end
      @(negedge clk);
      hw2reg.drained = 1'b1;
      drained_cycle = 0;
      clear_cycle = -1;
      for (int count = 1; count < 6; count++) begin
        @(negedge clk);
        hw2reg.drained = 1'b0;
        if (reg2hw.clear) begin
          check("drain during clear", reg2hw.drain, 1);
          if (clear_cycle < 0) clear_cycle = count;
        end
      end
      check("cycles from drained to clear", clear_cycle, 1);
      check("clear pulses", pulse_clear, 1);
      check("drain after clear", reg2hw.drain, 0);
      expect_read("STATUS", 0);
      expect_read("CTRL", 32'h1);
      expect_read("IRQ_STATUS", 32'h400);
      check("irq_o after the soft reset", irq, 1);
      expect_read("PAUSE", 32'd700);
      apb_write(offset_of("IRQ_STATUS"), 32'h400);
      check("irq_o after clear", irq, 0);
      apb_write(offset_of("CTRL"), 32'h0);
    end

    // No clear while drained stays low
    clear_pulses();
    apb_write(offset_of("CTRL"), 32'h2);
    repeat (100) @(negedge clk);
    check("clear without drained", pulse_clear, 0);
    expect_read("STATUS", 32'h1);
    hw2reg.drained = 1'b1;
    repeat (3) @(negedge clk);
    hw2reg.drained = 1'b0;
    check("clear pulses", pulse_clear, 1);
    expect_read("STATUS", 32'h0);
  endtask

  // One access whose setup phase is the current cycle, with a busy change for its access phase
  task automatic apb_access_here(logic [11:0] address, logic write, logic [31:0] data,
                                 int busy_ring, logic busy_in_access, output logic [31:0] read_data,
                                 output logic error);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr = address;
    apb_req.pwrite = write;
    apb_req.pwdata = write ? data : 32'h0;
    apb_req.pstrb = write ? 4'hF : 4'h0;
    apb_req.pprot = 3'($urandom);
    @(negedge clk);
    apb_req.penable = 1'b1;
    if (busy_ring >= 0) hw2reg.ring_busy[busy_ring] = busy_in_access;
    #1;
    if (apb_rsp.pready !== 1'b1) begin
      errors++;
      $display("%t ERROR access to 0x%03h did not complete in its access phase", $time, address);
    end
    read_data = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    @(posedge clk);
    #1;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  // A ring write whose access phase sees busy change from its setup phase
  task automatic ring_write_at_edge(int ring, string name, logic [31:0] data, logic busy_in_setup,
                                    logic busy_in_access, logic expect_error);
    logic [31:0] unused;
    logic error;
    @(negedge clk);
    hw2reg.ring_busy[ring] = busy_in_setup;
    apb_access_here(offset_of($sformatf("%s%0d", name, ring)), 1'b1, data, ring, busy_in_access,
                    unused, error);
    check($sformatf(
          "pslverr of %s%0d write with busy %0d then %0d", name, ring, busy_in_setup, busy_in_access
          ), error, expect_error);
  endtask

  // Base and size refused while the ring is enabled or busy, BUSY read back, other rings free
  task automatic test_ring_busy();
    $display("ring base and size writes against ENABLE and BUSY");
    for (int ring = 0; ring < NumRings; ring++) begin
      int other;
      other = (ring + 1) % NumRings;
      hw2reg.ring_busy = '0;
      apb_write(offset_of($sformatf("RING_SIZE%0d", ring)), 32'd12);
      apb_write(offset_of($sformatf("RING_BASE%0d", ring)), 32'h1000_0000);
      expect_read($sformatf("RING_CTRL%0d", ring), 32'h0);

      // Disabled and busy, as after ENABLE is cleared with records in flight
      hw2reg.ring_busy[ring] = 1'b1;
      expect_read($sformatf("RING_CTRL%0d", ring), 32'h2);
      apb_write(offset_of($sformatf("RING_SIZE%0d", ring)), 32'd20, 1'b1);
      apb_write(offset_of($sformatf("RING_BASE%0d", ring)), 32'h2000_0000, 1'b1);
      expect_read($sformatf("RING_SIZE%0d", ring), 32'd12);
      expect_read($sformatf("RING_BASE%0d", ring), 32'h1000_0000);
      check($sformatf("reg2hw.ring_size[%0d] while busy", ring), reg2hw.ring_size[ring], 12);
      check($sformatf("reg2hw.ring_base[%0d] while busy", ring), reg2hw.ring_base[ring],
            32'h1000_0000);

      // Tail writes and writes to bit 1 are accepted while busy
      apb_write(offset_of($sformatf("RING_TAIL%0d", ring)), 32'd5);
      expect_read($sformatf("RING_TAIL%0d", ring), 32'd5);
      apb_write(offset_of($sformatf("RING_CTRL%0d", ring)), 32'h2);
      expect_read($sformatf("RING_CTRL%0d", ring), 32'h2);
      check($sformatf("reg2hw.ring_enable[%0d] after a write of bit 1", ring),
            reg2hw.ring_enable[ring], 0);

      // The other rings are not locked by this one
      apb_write(offset_of($sformatf("RING_SIZE%0d", other)), 32'd7);
      expect_read($sformatf("RING_SIZE%0d", other), 32'd7);
      expect_read($sformatf("RING_CTRL%0d", other), 32'h0);

      // Busy falls: refused with busy in the access phase, accepted in the first idle cycle
      ring_write_at_edge(ring, "RING_BASE", 32'h3000_0000, 1'b1, 1'b1, 1'b1);
      ring_write_at_edge(ring, "RING_SIZE", 32'd30, 1'b0, 1'b1, 1'b1);
      expect_read($sformatf("RING_BASE%0d", ring), 32'h1000_0000);
      expect_read($sformatf("RING_SIZE%0d", ring), 32'd12);
      ring_write_at_edge(ring, "RING_BASE", 32'h4000_0000, 1'b1, 1'b0, 1'b0);
      ring_write_at_edge(ring, "RING_SIZE", 32'd40, 1'b1, 1'b0, 1'b0);
      expect_read($sformatf("RING_BASE%0d", ring), 32'h4000_0000);
      expect_read($sformatf("RING_SIZE%0d", ring), 32'd40);
      expect_read($sformatf("RING_CTRL%0d", ring), 32'h0);

      // Enabled and idle stays refused
      apb_write(offset_of($sformatf("RING_CTRL%0d", ring)), 32'h1);
      apb_write(offset_of($sformatf("RING_SIZE%0d", ring)), 32'd50, 1'b1);
      apb_write(offset_of($sformatf("RING_BASE%0d", ring)), 32'h5000_0000, 1'b1);
      expect_read($sformatf("RING_CTRL%0d", ring), 32'h1);
      hw2reg.ring_busy[ring] = 1'b1;
      expect_read($sformatf("RING_CTRL%0d", ring), 32'h3);

      // A re-enable while busy is accepted and restarts the tail
      apb_write(offset_of($sformatf("RING_CTRL%0d", ring)), 32'h0);
      apb_write(offset_of($sformatf("RING_TAIL%0d", ring)), 32'd9);
      apb_write(offset_of($sformatf("RING_CTRL%0d", ring)), 32'h1);
      check($sformatf("reg2hw.ring_enable[%0d] after an enable while busy", ring),
            reg2hw.ring_enable[ring], 1);
      expect_read($sformatf("RING_TAIL%0d", ring), 32'd0);
      expect_read($sformatf("RING_SIZE%0d", ring), 32'd40);
      apb_write(offset_of($sformatf("RING_CTRL%0d", ring)), 32'h0);
      hw2reg.ring_busy[ring] = 1'b0;
      expect_read($sformatf("RING_CTRL%0d", ring), 32'h0);
      apb_write(offset_of($sformatf("RING_SIZE%0d", ring)), 32'd10);
      expect_read($sformatf("RING_SIZE%0d", ring), 32'd10);
    end
  endtask

  // Model loads refused during a soft reset, and accepted from the first cycle after it
  task automatic test_load_soft_reset();
    logic [31:0] unused;
    logic [31:0] base;
    logic error;
    $display("model load writes during a soft reset");
    clear_pulses();
    apb_write(offset_of("CTRL"), 32'h2);
    apb_write(offset_of("MODEL_LOAD"), 32'h1, 1'b1);
    apb_write(offset_of("MODEL_LOAD"), 32'h0);
    repeat (2) @(posedge clk);
    check("load pulses during the soft reset", pulse_load, 0);

    // Ring registers keep the rules of other times and their values
    $display("ring register writes during a soft reset");
    apb_write(offset_of("RING_BASE1"), 32'h0008_0000);
    apb_write(offset_of("RING_SIZE1"), 32'd6);
    apb_write(offset_of("RING_TAIL1"), 32'd4);
    apb_read(offset_of("RING_BASE2"), base);
    hw2reg.ring_busy[2] = 1'b1;
    apb_write(offset_of("RING_BASE2"), 32'h0009_0000, 1'b1);
    hw2reg.ring_busy[2] = 1'b0;
    apb_write(offset_of("RING_CTRL0"), 32'h1);
    apb_write(offset_of("RING_SIZE0"), 32'd6, 1'b1);

    // Access phase in the clear cycle, where STATUS bit 0 still reads 1
    $display("model load in the last cycle of the soft reset");
    @(negedge clk);
    hw2reg.drained = 1'b1;
    apb_access_here(offset_of("MODEL_LOAD"), 1'b1, 32'h1, -1, 1'b0, unused, error);
    hw2reg.drained = 1'b0;
    check("pslverr of a load in the clear cycle", error, 1);
    check("clear pulses", pulse_clear, 1);
    repeat (2) @(posedge clk);
    check("load pulses from the clear cycle", pulse_load, 0);
    expect_read("RING_BASE1", 32'h0008_0000);
    expect_read("RING_SIZE1", 32'd6);
    expect_read("RING_TAIL1", 32'd4);
    expect_read("RING_BASE2", base);
    expect_read("RING_CTRL0", 32'h1);
    apb_write(offset_of("RING_CTRL0"), 32'h0);

    // Access phase in the first cycle after the clear
    $display("model load in the first cycle after a soft reset");
    apb_write(offset_of("CTRL"), 32'h2);
    clear_pulses();
    @(negedge clk);
    hw2reg.drained = 1'b1;
    @(negedge clk);
    hw2reg.drained = 1'b0;
    check("clear in the setup cycle", reg2hw.clear, 1);
    apb_access_here(offset_of("MODEL_LOAD"), 1'b1, 32'h1, -1, 1'b0, unused, error);
    check("pslverr of a load in the first cycle after the clear", error, 0);
    check("load pulse in the cycle after the access phase", reg2hw.model_load, 1);
    repeat (2) @(posedge clk);
    check("load pulses", pulse_load, 1);
    expect_read("STATUS", 32'h0);
  endtask

  // Interrupt sources in bit order
  string irq_names[IrqWidth] = '{
      "BEAT_RECORD",
      "EVENT_RECORD",
      "SNIPPET_RECORD",
      "RING_DROP",
      "RING_ERROR",
      "MODEL_ACCEPTED",
      "MODEL_REJECTED",
      "MODEL_SWAPPED",
      "SLOT_OVERFLOW",
      "SEARCH_BACK_DROP",
      "SOFT_RESET_DONE",
      "COND_COMMITTED"
  };

  // Compile-time check of the C header against the register model
  task automatic write_header_check();
    string outdir;
    int file;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    file = $fopen({outdir, "/regs_expected.h"}, "w");
    if (file == 0) begin
      errors++;
      $display("ERROR cannot write %s/regs_expected.h", outdir);
      return;
    end
    foreach (map[index]) begin
      string name;
      name = map[index].name;
      if (name.substr(0, 4) == "RING_") begin
        int ring;
        ring = name.getc(name.len() - 1) - "0";
        $fwrite(file, "_Static_assert(RBL_%s(%0d) == 0x%03hu, \"%s\");\n", name.substr(
                0, name.len() - 2), ring, map[index].offset, name);
      end else begin
        $fwrite(file, "_Static_assert(RBL_%s == 0x%03hu, \"%s\");\n", name, map[index].offset,
                name);
      end
    end
    $fwrite(file, "_Static_assert(RBL_ID_VALUE == 0x%08hu, \"ID\");\n", map[0].reset);
    begin
      reg_info_t info;
      info = map[find(offset_of("LEARN_TICKS"))];
      $fwrite(file, "_Static_assert(RBL_LEARN_TICKS_MIN == %0du, \"LEARN_TICKS min\");\n",
              info.low);
      $fwrite(file, "_Static_assert(RBL_LEARN_TICKS_MASK == 0x%08hu, \"LEARN_TICKS mask\");\n",
              info.mask);
    end
    foreach (map[index]) begin
      if (map[index].access == AccessRw && map[index].reset != 0) begin
        $fwrite(file, "_Static_assert(RBL_%s_RESET == 0x%08hu, \"%s reset\");\n", map[index].name,
                map[index].reset, map[index].name);
      end
    end
    foreach (irq_names[bit_index]) begin
      $fwrite(file, "_Static_assert(RBL_IRQ_%s == %0du, \"%s\");\n", irq_names[bit_index],
              bit_index, irq_names[bit_index]);
    end
    $fclose(file);
    $display("wrote %s/regs_expected.h with %0d offsets", outdir, map.size());
  endtask

  initial begin
    errors = 0;
    build_map();
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    $display("tb_regs test %s", test_name);
    reset_dut();
    case (test_name)
      "reset": test_reset_values();
      "access": test_access();
      "errors": test_errors();
      "pulses": test_pulses();
      "timebase": test_timebase();
      "irq": test_irq();
      "reset_mid_access": test_reset_mid_access();
      "soft_reset": test_soft_reset();
      "learn_ticks": test_learn_ticks();
      "lead_return": test_lead_return();
      "ring_busy": test_ring_busy();
      "load_soft_reset": test_load_soft_reset();
      "header": write_header_check();
      "all": begin
        test_reset_values();
        test_access();
        reset_dut();
        test_errors();
        test_pulses();
        test_timebase();
        test_irq();
        test_reset_mid_access();
        test_soft_reset();
        test_learn_ticks();
        test_lead_return();
        test_ring_busy();
        test_load_soft_reset();
      end
      default: begin
        errors++;
        $display("ERROR unknown test %s", test_name);
      end
    endcase
    repeat (4) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED on timeout");
    $finish;
  end

endmodule
