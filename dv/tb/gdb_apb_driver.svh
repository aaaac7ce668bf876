// =============================================================================
// gdb_apb_driver.svh : APB4 host driver
// =============================================================================

class gdb_apb_driver;

  virtual gdb_apb_if apb;
  virtual gdb_sys_if sys;
  semaphore          bus_lock;

  int unsigned       timeout_cycles                                           = 200000;
  int unsigned       last_wait_states;
  int unsigned       most_wait_states;
  longint            last_edge;  // edge at which the last transfer completed
  int unsigned       transfers;
  bit                timed_out;

  function new(virtual gdb_apb_if apb_bus, virtual gdb_sys_if sys_bus);
    apb      = apb_bus;
    sys      = sys_bus;
    bus_lock = new(1);
  endfunction

  // One transfer. With at_edge set the caller is already at a rising edge
  // and the setup phase starts there, which lets a test place an access in
  // the first cycle after reset.
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] address,
                          input logic [31:0] write_data, output logic [31:0] read_data,
                          output bit error, input logic [3:0] strobe = 4'hf, input bit at_edge = 0);
    int unsigned waits;

    bus_lock.get(1);
    if (!at_edge) @(posedge apb.i_clk);

    // Setup phase
    apb.psel    <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite  <= write;
    apb.paddr   <= address;
    apb.pwdata  <= write ? write_data : 32'h0;
    apb.pstrb   <= write ? strobe : 4'h0;
    apb.pprot   <= 3'b000;
    @(posedge apb.i_clk);

    // Access phase
    apb.penable <= 1'b1;
    waits = 0;
    timed_out = 0;
    forever begin
      @(posedge apb.i_clk);
      if (apb.pready === 1'b1) break;
      waits++;
      if (waits >= timeout_cycles) begin
        timed_out = 1;
        break;
      end
    end
    read_data = apb.prdata;
    error = apb.pslverr === 1'b1;
    last_edge = sys.edge_now();
    apb.psel    <= 1'b0;
    apb.penable <= 1'b0;
    apb.pwrite  <= 1'b0;

    last_wait_states = waits;
    if (waits > most_wait_states) most_wait_states = waits;
    transfers++;
    bus_lock.put(1);
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                       output bit error, input logic [3:0] strobe = 4'hf);
    logic [31:0] unused;
    transfer(1, address, data, unused, error, strobe);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data,
                      output bit error);
    transfer(0, address, 32'h0, data, error);
  endtask

endclass
