// APB4 requester

class rbl_apb_driver;

  virtual rbl_apb_if vif;

  int unsigned max_idle = 0;
  int unsigned timeout_cycles = 64;
  bit random_prot = 1'b1;
  bit verbose = 1'b0;
  int unsigned transfers;
  int unsigned errors;

  static int unsigned register_offset[string];

  function new(virtual rbl_apb_if vif);
    this.vif = vif;
    if (register_offset.num() == 0) build_map();
  endfunction

  // Register map of the interface page
  static function void build_map();
    register_offset["ID"] = 'h000;
    register_offset["CTRL"] = 'h004;
    register_offset["STATUS"] = 'h008;
    register_offset["TIME_LO"] = 'h010;
    register_offset["TIME_HI"] = 'h014;
    register_offset["IRQ_STATUS"] = 'h020;
    register_offset["IRQ_ENABLE"] = 'h024;
    register_offset["BEAT_COUNT"] = 'h030;
    register_offset["SLOT_OVERFLOW"] = 'h034;
    register_offset["SEARCH_BACK"] = 'h038;
    register_offset["SEARCH_BACK_DROP"] = 'h03C;
    register_offset["COND_SELECT"] = 'h040;
    register_offset["COND_COMMIT"] = 'h044;
    register_offset["COND_COEF_INDEX"] = 'h048;
    register_offset["COND_COEF_DATA"] = 'h04C;
    register_offset["BEAT_SHIFT"] = 'h050;
    register_offset["LEAD_OFF_DEBOUNCE"] = 'h060;
    register_offset["RUN_LIMIT"] = 'h064;
    register_offset["FLAT_THRESHOLD"] = 'h068;
    register_offset["NOISE_THRESHOLD"] = 'h06C;
    register_offset["QUALITY"] = 'h070;
    register_offset["RSYNC_DELAY"] = 'h080;
    register_offset["RSYNC_WIDTH"] = 'h084;
    register_offset["REFRACTORY"] = 'h088;
    register_offset["PAUSE"] = 'h08C;
    register_offset["LEAD_ENABLE"] = 'h090;
    register_offset["LEARN_TICKS"] = 'h098;
    register_offset["PRE_FIDUCIAL"] = 'h0A0;
    register_offset["MODEL_ADDR"] = 'h0C0;
    register_offset["MODEL_LOAD"] = 'h0C4;
    register_offset["MODEL_STATUS"] = 'h0C8;
    register_offset["MODEL_PENDING"] = 'h0CC;
    register_offset["RING_CTRL"] = 'h100;
    register_offset["RING_BASE"] = 'h104;
    register_offset["RING_SIZE"] = 'h108;
    register_offset["RING_HEAD"] = 'h10C;
    register_offset["RING_TAIL"] = 'h110;
    register_offset["RING_DROPS"] = 'h114;
    register_offset["RING_FAILED"] = 'h118;
    register_offset["RING_ERROR"] = 'h11C;
    register_offset["WRITE_BURSTS"] = 'h160;
    register_offset["PACER_CTRL"] = 'h180;
    register_offset["PACER_SLOPE"] = 'h184;
    register_offset["PACER_WIDTH"] = 'h188;
    register_offset["PACER_BLANK"] = 'h18C;
    register_offset["PACER_COUNT"] = 'h190;
    register_offset["EVENT_ENABLE"] = 'h1A0;
    register_offset["HEART_RATE_INTERVAL"] = 'h1A4;
    register_offset["RUN_LENGTH"] = 'h1A8;
    register_offset["BIGEMINY_LENGTH"] = 'h1AC;
    register_offset["HEART_RATE"] = 'h1B0;
    register_offset["EVENT_DROPS"] = 'h1B4;
    register_offset["SNIPPET_POLICY"] = 'h1C0;
    register_offset["SNIPPET_REQUEST"] = 'h1C4;
    register_offset["SNIPPET_TRUNCATED"] = 'h1C8;
  endfunction

  // Resolve a register name, with the ring number for ring registers
  static function logic [11:0] address_of(string name, int unsigned ring = 0);
    if (register_offset.num() == 0) build_map();
    if (!register_offset.exists(name)) begin
      $error("apb: unknown register %s", name);
      return 12'hFFF;
    end
    if (name.substr(0, 4) == "RING_") return 12'(register_offset[name] + 'h20 * ring);
    return 12'(register_offset[name]);
  endfunction

  // Wait for reset release and two more cycles
  task wait_reset();
    vif.driver_cb.req <= '0;
    while (vif.rst_ni !== 1'b1) @(vif.driver_cb);
    repeat (2) @(vif.driver_cb);
  endtask

  // Run one transfer, setup phase then access phase
  task transfer(input logic [11:0] addr, input bit write, input logic [31:0] wdata,
                input logic [3:0] strobe, output logic [31:0] rdata, output bit error);
    apb_req_t request;
    int unsigned waited = 0;

    repeat ($urandom_range(max_idle)) @(vif.driver_cb);

    request = '0;
    request.paddr = addr;
    request.pprot = random_prot ? 3'($urandom) : 3'b000;
    request.psel = 1'b1;
    request.pwrite = write;
    request.pwdata = write ? wdata : 32'($urandom);
    request.pstrb = write ? strobe : 4'h0;
    vif.driver_cb.req <= request;
    @(vif.driver_cb);

    request.penable = 1'b1;
    vif.driver_cb.req <= request;
    @(vif.driver_cb);
    while (vif.driver_cb.rsp.pready !== 1'b1) begin
      waited++;
      if (waited >= timeout_cycles) begin
        $error("apb: no pready after %0d cycles at 0x%03h", waited, addr);
        break;
      end
      @(vif.driver_cb);
    end

    rdata = vif.driver_cb.rsp.prdata;
    error = (vif.driver_cb.rsp.pslverr !== 1'b0) || (waited >= timeout_cycles);
    vif.driver_cb.req <= '0;

    transfers++;
    if (error) errors++;
    if (verbose)
      $display("[%0t] apb %s 0x%03h %08h%s", $time, write ? "write" : "read ", addr,
               write ? wdata : rdata, error ? " pslverr" : "");
  endtask

  task write(input logic [11:0] addr, input logic [31:0] data, output bit error,
             input logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    transfer(addr, 1'b1, data, strobe, unused, error);
  endtask

  task read(input logic [11:0] addr, output logic [31:0] data, output bit error);
    transfer(addr, 1'b0, '0, 4'h0, data, error);
  endtask

  // Access by register name
  task write_register(input string name, input logic [31:0] data, output bit error,
                      input int unsigned ring = 0);
    write(address_of(name, ring), data, error);
  endtask

  task read_register(input string name, output logic [31:0] data, output bit error,
                     input int unsigned ring = 0);
    read(address_of(name, ring), data, error);
  endtask

  // Write a register that must accept the value
  task set_register(input string name, input logic [31:0] data, input int unsigned ring = 0);
    bit error;
    write_register(name, data, error, ring);
    if (error) $error("apb: write of %08h to %s refused", data, name);
  endtask

  task get_register(input string name, output logic [31:0] data, input int unsigned ring = 0);
    bit error;
    read_register(name, data, error, ring);
    if (error) $error("apb: read of %s refused", name);
  endtask

  // Start or stop the signal path
  task set_run(input bit run);
    set_register("CTRL", {31'd0, run});
  endtask

  // Start a soft reset and wait until the busy bit clears
  task soft_reset(input bit run = 1'b0, input int unsigned timeout = 100000);
    logic [31:0] status;
    int unsigned polls = 0;
    set_register("CTRL", {30'd0, 1'b1, run});
    do begin
      get_register("STATUS", status);
      polls++;
    end while (status[0] && polls < timeout);
    if (status[0]) $error("apb: soft reset still busy after %0d polls", polls);
  endtask

  // Read the 48-bit timebase
  task read_time(output tick_t value);
    logic [31:0] low;
    logic [31:0] high;
    get_register("TIME_LO", low);
    get_register("TIME_HI", high);
    value = {high[15:0], low};
  endtask

  // Write one shadow coefficient
  task write_coefficient(input logic [7:0] index, input logic [31:0] data);
    set_register("COND_COEF_INDEX", {24'd0, index});
    set_register("COND_COEF_DATA", data);
  endtask

  // Read one shadow coefficient
  task read_coefficient(input logic [7:0] index, output logic [31:0] data);
    set_register("COND_COEF_INDEX", {24'd0, index});
    get_register("COND_COEF_DATA", data);
  endtask

  // Request a filter commit and wait until it is taken
  task commit_coefficients(input int unsigned timeout = 100000);
    logic [31:0] status;
    int unsigned polls = 0;
    set_register("COND_COMMIT", 32'd1);
    do begin
      get_register("STATUS", status);
      polls++;
    end while (status[1] && polls < timeout);
    if (status[1]) $error("apb: commit still pending after %0d polls", polls);
  endtask

endclass
