// ============================================================================
// pa_tb_apb_host.svh : APB transfers shared by the testbench hosts
// ============================================================================

// Include in a package that defines ADDR_W and pa_tb_log.
class pa_tb_apb_host;
  virtual pa_tb_bus_if              bus;
  semaphore                         bus_lock;
  bit                  [ADDR_W-1:0] error_address;
  int                               last_waits;
  longint                           last_done;
  int                               error_codes   [$];
  int                               completed_in_reset;

  function new(virtual pa_tb_bus_if bus, bit [ADDR_W-1:0] error_address);
    this.bus           = bus;
    this.error_address = error_address;
    bus_lock           = new(1);
    completed_in_reset = 0;
    bus.psel           = 1'b0;
    bus.penable        = 1'b0;
    bus.pwrite         = 1'b0;
    bus.paddr          = '0;
    bus.pwdata         = '0;
    bus.pstrb          = '0;
    bus.pprot          = '0;
  endfunction

  // ---- Hooks ----
  virtual function void shadow_write(bit [ADDR_W-1:0] address, bit [31:0] data, bit [3:0] strobe);
  endfunction

  virtual function string error_name(int code);
    return $sformatf("%0d", code);
  endfunction

  // ---- Bus transfer ----
  task transfer(input bit write, input bit [ADDR_W-1:0] address, input bit [31:0] data,
                input bit [3:0] strobe, output bit [31:0] read_data, output bit error);
    bus_lock.get(1);
    @(negedge bus.clk);
    transfer_body(write, address, data, strobe, read_data, error);
    bus_lock.put(1);
  endtask

  // Transfer whose access phase is sampled by the edge that ends cycle
  // `at_cycle`, the cycle numbering of the recorded strobes. The bus is taken
  // early, so the report reader cannot delay it.
  task transfer_at(input bit write, input bit [ADDR_W-1:0] address, input bit [31:0] data,
                   input longint at_cycle, output bit [31:0] read_data, output bit error,
                   input bit [3:0] strobe = 4'hF);
    bus_lock.get(1);
    @(negedge bus.clk);
    if (bus.cycle > at_cycle - 1)
      pa_tb_log::error($sformatf("transfer for cycle %0d asked at cycle %0d", at_cycle, bus.cycle));
    while (bus.cycle < at_cycle - 1) @(negedge bus.clk);
    transfer_body(write, address, data, strobe, read_data, error);
    if (last_done - 1 != at_cycle)
      pa_tb_log::error($sformatf("transfer for cycle %0d took cycle %0d", at_cycle, last_done - 1));
    bus_lock.put(1);
  endtask

  // Inputs change on the falling edge, and outputs are read at the rising
  // edge that completes the transfer. The select drops just after that edge
  // so that a following transfer can start at the next falling edge. The
  // caller holds the bus and starts at a falling edge.
  task transfer_body(input bit write, input bit [ADDR_W-1:0] address, input bit [31:0] data,
                     input bit [3:0] strobe, output bit [31:0] read_data, output bit error);
    int waits = 0;
    bus.psel    = 1'b1;
    bus.penable = 1'b0;
    bus.pwrite  = write;
    bus.paddr   = address;
    bus.pwdata  = write ? data : 32'h0;
    bus.pstrb   = write ? strobe : 4'h0;
    bus.pprot   = 3'b000;
    @(negedge bus.clk);
    bus.penable = 1'b1;
    forever begin
      @(posedge bus.clk);
      if (bus.pready === 1'b1) break;
      waits++;
      if (waits == 64) begin
        pa_tb_log::error(
            $sformatf(
            "APB %s of %h: no bus.pready after 64 cycles", write ? "write" : "read", address));
        break;
      end
    end
    // A test that holds a transfer across a reset reads this count
    if (bus.rst_n !== 1'b1) completed_in_reset++;
    read_data = bus.prdata;
    error     = bus.pslverr;
    if ($isunknown(bus.prdata) && !write)
      pa_tb_log::error($sformatf("APB read of %h returns unknown bits", address));
    if ($isunknown(bus.pslverr))
      pa_tb_log::error($sformatf("APB bus.pslverr unknown at %h", address));
    #1;
    bus.psel    = 1'b0;
    bus.penable = 1'b0;
    last_waits  = waits;
    last_done   = bus.cycle;
  endtask

  // ---- Reads and writes ----
  // Write at a given cycle, with the shadows kept
  task write_at(input bit [ADDR_W-1:0] address, input bit [31:0] data, input longint at_cycle,
                output bit error);
    bit [31:0] ignored;
    transfer_at(1'b1, address, data, at_cycle, ignored, error);
    if (!error) shadow_write(address, data, 4'hF);
  endtask

  task write(input bit [ADDR_W-1:0] address, input bit [31:0] data, output bit error,
             input bit [3:0] strobe = 4'hF);
    bit [31:0] ignored;
    transfer(1'b1, address, data, strobe, ignored, error);
    if (!error) shadow_write(address, data, strobe);
  endtask

  task read(input bit [ADDR_W-1:0] address, output bit [31:0] data, output bit error);
    transfer(1'b0, address, 32'h0, 4'h0, data, error);
  endtask

  // Write that must be accepted
  task write_ok(input bit [ADDR_W-1:0] address, input bit [31:0] data,
                input bit [3:0] strobe = 4'hF);
    bit error;
    write(address, data, error, strobe);
    if (error) pa_tb_log::error($sformatf("write of %h to %h refused", data, address));
  endtask

  task read_ok(input bit [ADDR_W-1:0] address, output bit [31:0] data);
    bit error;
    read(address, data, error);
    if (error) pa_tb_log::error($sformatf("read of %h refused", address));
  endtask

  // Access that must be refused with the given code
  task expect_refusal(input bit write, input bit [ADDR_W-1:0] address, input bit [31:0] data,
                      input int code, input string what, input bit [3:0] strobe = 4'hF);
    bit [31:0] value;
    bit        error;
    transfer(write, address, data, strobe, value, error);
    if (!error) begin
      pa_tb_log::error($sformatf("%s: accepted, expected error %s", what, error_name(code)));
      if (write) shadow_write(address, data, strobe);
      return;
    end
    if (!write && value != 0)
      pa_tb_log::error($sformatf("%s: refused read returns %h", what, value));
    read_ok(error_address, value);
    error_codes.push_back(value[3:0]);
    if (value[3:0] != code)
      pa_tb_log::error($sformatf("%s: ERROR reads %0d, expected %0d", what, value[3:0], code));
  endtask

  // ---- Reset ----
  // Holds a transfer open while bus.rst_n is low and checks that it never
  // completes
  task probe_reset(input int cycles, input bit [ADDR_W-1:0] address = '0);
    bus_lock.get(1);
    @(negedge bus.clk);
    bus.psel    = 1'b1;
    bus.penable = 1'b0;
    bus.pwrite  = 1'b0;
    bus.paddr   = address;
    @(negedge bus.clk);
    bus.penable = 1'b1;
    repeat (cycles) begin
      @(posedge bus.clk);
      if (bus.rst_n !== 1'b0) pa_tb_log::error("probe_reset ran past the reset");
      if (bus.pready !== 1'b0) pa_tb_log::error("bus.pready is not low while bus.rst_n is low");
    end
    #1;
    bus.psel    = 1'b0;
    bus.penable = 1'b0;
    bus_lock.put(1);
  endtask

endclass
