// Register block under random register traffic, checked against the register map

module tb_config;
  import nd_pkg::*;
  import nd_reg_pkg::*;

  localparam int unsigned Accesses = 6000;
  localparam int unsigned MonitorCounters = 33;
  localparam int unsigned ReadbackEntries = 16;
  localparam int unsigned Inputs = 3;
  // Blocks under test: the full chip, and a 16 x 16 chip beside it
  localparam int unsigned Sizes = 2;
  localparam int unsigned SmallColumns = 2;
  localparam int unsigned SmallCoreRows = 2;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.0 clk = !clk;
  end

  // Device under test
  logic [ChipIdWidth-1:0] chip_id;
  logic reg_write;
  logic reg_read;
  logic [RegAddrWidth-1:0] reg_addr;
  logic [RegDataWidth-1:0] reg_wdata;
  nd_config_t config_value;
  logic timing_write;
  logic mask_reload;
  logic monitor_clear;
  logic [Sizes-1:0] op_valid;
  nd_bcast_op_t [Sizes-1:0] op;
  logic op_ready;
  logic matrix_ready;
  logic [TagWidth:0] occupancy;
  logic settling;
  logic aligned;
  nd_lane_code_e active_lanes;
  logic [MonitorCounters-1:0][MonitorWidth-1:0] monitor;
  logic [Inputs-1:0] input_lock;
  logic [Inputs-1:0] input_forwarding;
  logic [Inputs-1:0] forward_valid;
  nd_readback_t [Inputs-1:0] forward_entry;
  logic [Inputs-1:0] forward_ready;
  logic readback_valid;
  nd_readback_t readback;
  logic [1:0] readback_origin;
  logic readback_pop;
  logic tmr_corrected;
  logic readback_dropped;
  logic [Sizes-1:0] read_dropped;

  nd_config u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .chip_id_i         (chip_id),
      .reg_write_i       (reg_write),
      .reg_read_i        (reg_read),
      .reg_addr_i        (reg_addr),
      .reg_wdata_i       (reg_wdata),
      .config_o          (config_value),
      .timing_write_o    (timing_write),
      .mask_reload_o     (mask_reload),
      .monitor_clear_o   (monitor_clear),
      .op_valid_o        (op_valid[0]),
      .op_o              (op[0]),
      .op_ready_i        (op_ready),
      .matrix_valid_i    (1'b0),
      .matrix_item_i     ('0),
      .matrix_column_i   ('0),
      .matrix_ready_o    (matrix_ready),
      .occupancy_i       (occupancy),
      .settling_i        (settling),
      .aligned_i         (aligned),
      .active_lanes_i    (active_lanes),
      .monitor_i         (monitor),
      .input_lock_i      (input_lock),
      .input_forwarding_i(input_forwarding),
      .forward_valid_i   (forward_valid),
      .forward_entry_i   (forward_entry),
      .forward_ready_o   (forward_ready),
      .readback_valid_o  (readback_valid),
      .readback_o        (readback),
      .readback_origin_o (readback_origin),
      .readback_pop_i    (readback_pop),
      .tmr_corrected_o   (tmr_corrected),
      .readback_dropped_o(readback_dropped),
      .read_dropped_o    (read_dropped[0])
  );

  // The 16 x 16 block sees the same traffic. Its readback queue holds the same
  // entries, so only its operations and dropped reads are checked.
  nd_config #(
      .NUM_COLUMNS  (SmallColumns),
      .NUM_CORE_ROWS(SmallCoreRows)
  ) u_dut_small (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .chip_id_i         (chip_id),
      .reg_write_i       (reg_write),
      .reg_read_i        (reg_read),
      .reg_addr_i        (reg_addr),
      .reg_wdata_i       (reg_wdata),
      .config_o          (),
      .timing_write_o    (),
      .mask_reload_o     (),
      .monitor_clear_o   (),
      .op_valid_o        (op_valid[1]),
      .op_o              (op[1]),
      .op_ready_i        (op_ready),
      .matrix_valid_i    (1'b0),
      .matrix_item_i     ('0),
      .matrix_column_i   ('0),
      .matrix_ready_o    (),
      .occupancy_i       (occupancy),
      .settling_i        (settling),
      .aligned_i         (aligned),
      .active_lanes_i    (active_lanes),
      .monitor_i         (monitor),
      .input_lock_i      (input_lock),
      .input_forwarding_i(input_forwarding),
      .forward_valid_i   (forward_valid),
      .forward_entry_i   (forward_entry),
      .forward_ready_o   (),
      .readback_valid_o  (),
      .readback_o        (),
      .readback_origin_o (),
      .readback_pop_i    (readback_pop),
      .tmr_corrected_o   (),
      .readback_dropped_o(),
      .read_dropped_o    (read_dropped[1])
  );

  // Register map
  // Writable bits and reset values of the read-write registers, as the
  // register table gives them, with 0 for every other address.
  logic [15:0] writable[128];
  logic [15:0] reset_value[128];
  logic [15:0] shadow[128];
  logic [15:0] monitor_hold;

  function automatic void define_register(input int address, input logic [15:0] mask,
                                          input logic [15:0] value);
    writable[address] = mask;
    reset_value[address] = value;
  endfunction

  function automatic void define_map();
    foreach (writable[address]) begin
      writable[address] = '0;
      reset_value[address] = '0;
    end
    define_register('h01, 16'h03FF, 16'd500);
    define_register('h02, 16'h0003, 16'd0);
    define_register('h03, 16'h0001, 16'd0);
    define_register('h04, 16'h07FF, 16'h0060);
    define_register('h05, 16'h00FF, 16'd16);
    define_register('h06, 16'h00FF, 16'd50);
    define_register('h07, 16'hFFFF, 16'd4095);
    define_register('h08, 16'hFFFF, 16'd1024);
    define_register('h09, 16'hFFFF, 16'hFFFF);
    define_register('h0A, 16'hFFFF, 16'hFFFF);
    define_register('h0B, 16'hFFFF, 16'hFFFF);
    define_register('h0C, 16'h0003, 16'h0003);
    define_register('h0D, 16'h01FF, 16'h0001);
    define_register('h0E, 16'h00FF, 16'h00FF);
    define_register('h0F, 16'h00FF, 16'h00FF);
    define_register('h10, 16'h01FF, 16'd0);
    define_register('h11, 16'h80FF, 16'd0);
    define_register('h14, 16'h0FFF, 16'd0);
    define_register('h18, 16'h01FF, 16'd0);
    define_register('h19, 16'h000F, 16'd0);
  endfunction

  // Values the units must see, with the register table's substitutions
  function automatic nd_config_t expected_config();
    nd_config_t value;
    logic [1:0] lane_code;
    value = '0;
    value.latency = shadow['h01][9:0];
    value.window_code = shadow['h02][1:0];
    value.self_trigger = shadow['h03][0];
    value.out_mode.raw_map = shadow['h04][0];
    value.out_mode.tot_off = shadow['h04][1];
    value.out_mode.prefix_table = shadow['h04][4:2];
    value.out_mode.bcid_enable = shadow['h04][5];
    value.out_mode.l1id_enable = shadow['h04][6];
    lane_code = shadow['h04][8:7];
    value.out_mode.lanes = nd_lane_code_e'((lane_code == 2'd3) ? 2'd2 : lane_code);
    value.out_mode.fine_time = shadow['h04][9];
    value.out_mode.source_field = shadow['h04][10];
    value.stream_events = (shadow['h05][7:0] == 8'd0) ? 8'd1 : shadow['h05][7:0];
    value.service_ratio = (shadow['h06][7:0] == 8'd1) ? 8'd2 : shadow['h06][7:0];
    value.build_timeout = shadow['h07];
    value.resync_bound = shadow['h08];
    value.column_enable = {shadow['h0C][1:0], shadow['h0B], shadow['h0A], shadow['h09]};
    value.inject_width = (shadow['h0D][3:0] == 4'd0) ? 4'd1 : shadow['h0D][3:0];
    value.inject_step = shadow['h0D][4];
    value.inject_fine_phase = (shadow['h0D][8:5] > 4'd11) ? 4'd11 : shadow['h0D][8:5];
    value.inject_row_mask = shadow['h0E][7:0];
    value.inject_col_mask = shadow['h0F][7:0];
    for (int index = 0; index < Inputs; index++) begin
      value.merge_control.inputs[index].enable = shadow['h18][3*index];
      value.merge_control.inputs[index].lane   = shadow['h18][3*index+1+:2];
    end
    value.data_pace = shadow['h19][3:0];
    return value;
  endfunction

  // Monitor counter at an address, or -1: counter k at 0x40+2k and 0x41+2k,
  // and counter 32 at 0x3E and 0x3F below them
  function automatic int monitor_counter(input int address);
    if (address == 'h3E || address == 'h3F) return 32;
    if (address >= 'h40 && address < 'h80) return (address - 'h40) / 2;
    return -1;
  endfunction

  // Read value of one address, taken before the read's clock edge
  function automatic logic [15:0] expected_read(input int address);
    int counter;
    if (address == 'h00) return 16'h0100 | 16'(chip_id);
    if (address == 'h17) begin
      return {input_forwarding, input_lock, 2'(active_lanes), aligned, settling, 6'(occupancy)};
    end
    counter = monitor_counter(address);
    if (counter >= 0) begin
      if (address % 2 == 0) begin
        monitor_hold = monitor[counter][31:16];
        return monitor[counter][15:0];
      end
      return monitor_hold;
    end
    return shadow[address];
  endfunction

  // Core columns and core rows of each block
  function automatic int core_columns(input int size);
    return (size == 0) ? int'(MatrixCols / CoreSize) : int'(SmallColumns);
  endfunction

  function automatic int core_rows(input int size);
    return (size == 0) ? int'(MatrixRows / CoreSize) : int'(SmallCoreRows);
  endfunction

  // Enable of a core column, as the column enable registers hold it
  function automatic bit column_enabled(input int column);
    logic [49:0] enables;
    enables = {shadow['h0C][1:0], shadow['h0B], shadow['h0A], shadow['h09]};
    return enables[column];
  endfunction

  // Operation a write queues, if any. A pixel or counter read of a disabled
  // column, or addressed outside the block's matrix, queues none and is counted
  // as dropped instead.
  function automatic bit expected_op(input int size, input int address, input logic [15:0] data,
                                     output nd_bcast_op_t value, output bit dropped,
                                     output bit outside);
    int columns;
    int rows;
    columns = core_columns(size);
    rows = core_rows(size);
    dropped = 1'b0;
    outside = 1'b0;
    value = '0;
    value.column = shadow['h11][7:2];
    value.row = shadow['h10][8:0];
    value.pair = shadow['h11][1:0];
    value.data = data;
    case (address)
      'h12: begin
        value.op = BcastPixWrite;
        value.all_rows = shadow['h11][15];
      end
      'h13: begin
        value.op = BcastPixRead;
        outside = (int'(shadow['h10][8:0]) >= 8 * rows) || (int'(shadow['h11][7:0]) >= 4 * columns);
      end
      'h15: begin
        value.op = BcastCountRead;
        value.column = shadow['h14][5:0];
        value.row = 9'(shadow['h14][11:6]);
        value.pair = '0;
        // Counter 0 stored, 1 lost, 2 and 3 dropped
        value.data = (data[1:0] == 2'd3) ? 16'd2 : {14'd0, data[1:0]};
        outside = (int'(shadow['h14][5:0]) >= columns) || (int'(shadow['h14][11:6]) >= rows);
      end
      default: return 0;
    endcase
    if ((value.op != BcastPixWrite) && (outside || !column_enabled(int'(value.column)))) begin
      dropped = 1'b1;
      return 0;
    end
    return 1;
  endfunction

  // Addresses: mostly read-write registers, and the rest spread over the
  // read-only, write-only, monitor and unlisted ones
  function automatic int random_address();
    int pick;
    int address;
    pick = int'($urandom_range(9));
    if (pick == 0) return ($urandom_range(1) == 0) ? 'h00 : 'h17;
    if (pick == 1) return int'($urandom_range('h16, 'h12));
    if (pick == 2)
      return ($urandom_range(
          15
      ) == 0) ? 'h3E + int'($urandom_range(
          1
      )) : 'h40 + int'($urandom_range(
          'h3F
      ));
    if (pick == 3) return int'($urandom_range('h3D, 'h1A));
    address = int'($urandom_range('h14, 'h01));
    if (address == 'h12) return 'h18;
    if (address == 'h13) return 'h19;
    return address;
  endfunction

  // Data: the values the register table substitutes come up often
  function automatic logic [15:0] random_data();
    int pick;
    pick = int'($urandom_range(23));
    case (pick)
      0: return 16'h0000;
      1: return 16'h0001;
      2: return 16'h0100;
      3: return 16'h0101;
      4: return 16'h0180;
      5: return 16'h01E0;
      6: return 16'h0010;
      7: return 16'hFFFF;
      default: return 16'($urandom);
    endcase
  endfunction

  int unsigned errors;
  int unsigned checks;

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 10) $error("%s", message);
    end
  endfunction

  // Outputs
  // Readbacks are expected per origin, since the queue keeps their order
  // within one origin only
  nd_readback_t readbacks[Inputs+1][$];
  nd_bcast_op_t ops[Sizes][$];
  int unsigned substitutions[4];
  int unsigned readback_checks;
  int unsigned forward_checks;
  int unsigned forward_drops;
  bit forward_traffic;
  bit forward_into_full;
  bit [Inputs-1:0] forward_taken;
  int unsigned op_checks;
  bit overflow;
  longint cycle;
  longint dropped_read_cycles[Sizes][$];
  int unsigned dropped_reads[Sizes];
  int unsigned dropped_counts[Sizes];
  int unsigned outside_reads[Sizes][2];
  int unsigned counter_reads[4];

  always @(negedge clk) begin
    if (rst_n) begin
      check(config_value == expected_config(), $sformatf(
            "configuration %h, expected %h", config_value, expected_config()));
      check(!tmr_corrected, "correction without an upset");
      check(!readback_dropped || overflow, "readback entry dropped");
      substitutions[0] += int'(shadow['h04][8:7] == 2'd3);
      substitutions[1] += int'(shadow['h05][7:0] == 8'd0);
      substitutions[2] += int'(shadow['h06][7:0] == 8'd1);
      substitutions[3] += int'(shadow['h0D][3:0] == 4'd0);
    end
  end

  // A dropped read counts once, within 16 cycles of its write
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int size = 0; size < Sizes; size++) begin
      if (rst_n && read_dropped[size]) begin
        if (dropped_read_cycles[size].size() == 0) begin
          check(0, $sformatf("block %0d: read counted as dropped with none dropped", size));
        end else begin
          check(cycle - dropped_read_cycles[size][0] <= 16, $sformatf(
                "block %0d: dropped read counted %0d cycles after its write",
                size,
                cycle - dropped_read_cycles[size][0]
                ));
          void'(dropped_read_cycles[size].pop_front());
          dropped_counts[size]++;
        end
      end
      if (rst_n && (dropped_read_cycles[size].size() != 0)
          && (cycle - dropped_read_cycles[size][0] > 16)) begin
        check(0, $sformatf("block %0d: dropped read not counted within 16 cycles", size));
        void'(dropped_read_cycles[size].pop_front());
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && readback_valid && readback_pop) begin
      if (readbacks[readback_origin].size() == 0) begin
        check(0, $sformatf("readback %h of origin %0d with none expected", readback, readback_origin
              ));
      end else begin
        check(readback == readbacks[readback_origin][0], $sformatf(
              "readback %h of origin %0d, not %h",
              readback,
              readback_origin,
              readbacks[readback_origin][0]
              ));
        void'(readbacks[readback_origin].pop_front());
        readback_checks++;
        forward_checks += int'(readback_origin != 0);
      end
    end
    for (int size = 0; size < Sizes; size++) begin
      if (rst_n && op_valid[size] && op_ready) begin
        if (ops[size].size() == 0) begin
          check(0, $sformatf("block %0d: operation %h with none expected", size, op[size]));
        end else begin
          check(op[size] == ops[size][0], $sformatf(
                "block %0d: operation %h, expected %h", size, op[size], ops[size][0]));
          void'(ops[size].pop_front());
          op_checks++;
        end
      end
    end
  end

  // Forwarded readbacks
  // Each input offers an entry now and then and holds it until it is taken,
  // as a receiver does. An entry taken while the queue is full is dropped
  // and counted.

  always @(posedge clk) begin
    if (rst_n) begin
      check($onehot0(forward_valid & forward_ready), $sformatf(
            "inputs %b taken in one cycle", forward_valid & forward_ready));
      check((forward_ready & ~forward_valid) == '0, "input ready without an entry");
      check(!(reg_read && (forward_ready != '0)), "input taken beside a register read");
      for (int index = 0; index < Inputs; index++) begin
        if (forward_valid[index] && forward_ready[index]) begin
          forward_taken[index] = 1'b1;
          if (forward_into_full) begin
            check(readback_dropped, $sformatf(
                  "entry of input %0d taken into a full queue and not counted", index));
            forward_drops++;
          end else begin
            readbacks[index+1].push_back(forward_entry[index]);
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int index = 0; index < Inputs; index++) begin
      if (forward_taken[index]) begin
        forward_valid[index] = 1'b0;
        forward_taken[index] = 1'b0;
      end
      if (!forward_valid[index] && forward_traffic && ($urandom_range(15) == 0)) begin
        forward_valid[index] = 1'b1;
        forward_entry[index] = nd_readback_t'({$urandom, $urandom});
      end
    end
  end

  // Operations and dropped reads that a register write gives in each block
  function automatic void note_write(input int address, input logic [15:0] data);
    nd_bcast_op_t new_op;
    bit dropped;
    bit outside;
    for (int size = 0; size < Sizes; size++) begin
      if (expected_op(size, address, data, new_op, dropped, outside)) ops[size].push_back(new_op);
      if (dropped) begin
        dropped_read_cycles[size].push_back(cycle);
        dropped_reads[size]++;
        if (outside) outside_reads[size][address=='h15]++;
      end
    end
    if (address == 'h15) counter_reads[data[1:0]]++;
    shadow[address] = (shadow[address] & ~writable[address]) | (data & writable[address]);
  endfunction

  // One register write in a command period of its own
  task automatic write_register(input int address, input logic [15:0] data);
    @(negedge clk);
    readback_pop = readback_valid;
    reg_write = 1'b1;
    reg_addr = RegAddrWidth'(address);
    reg_wdata = data;
    #0.1;
    note_write(address, data);
    repeat (3) begin
      @(negedge clk);
      reg_write = 1'b0;
      readback_pop = readback_valid;
    end
  endtask

  // Core counter read and pixel read of one address
  task automatic read_core(input int column, input int row);
    write_register('h14, 16'({row[5:0], column[5:0]}));
    write_register('h15, 16'($urandom_range(3)));
  endtask

  task automatic read_pixel(input int row, input int pair, input bit all_rows);
    write_register('h10, 16'(row));
    write_register('h11, {all_rows, 7'd0, 8'(pair)});
    write_register('h13, 16'($urandom));
  endtask

  initial begin
    int address;
    logic [15:0] data;
    nd_readback_t entry;

    errors = 0;
    checks = 0;
    readback_checks = 0;
    forward_checks = 0;
    forward_drops = 0;
    forward_traffic = 1'b0;
    forward_into_full = 1'b0;
    forward_taken = '0;
    forward_valid = '0;
    forward_entry = '0;
    input_lock = '0;
    input_forwarding = '0;
    op_checks = 0;
    overflow = 1'b0;
    cycle = 0;
    dropped_reads = '{default: 0};
    dropped_counts = '{default: 0};
    outside_reads = '{default: '{default: 0}};
    counter_reads = '{default: 0};
    substitutions = '{default: 0};
    define_map();
    foreach (shadow[index]) shadow[index] = reset_value[index];
    monitor_hold = '0;
    chip_id = ChipIdWidth'($urandom);
    reg_write = 1'b0;
    reg_read = 1'b0;
    reg_addr = '0;
    reg_wdata = '0;
    op_ready = 1'b0;
    readback_pop = 1'b0;
    occupancy = '0;
    settling = 1'b0;
    aligned = 1'b0;
    active_lanes = Lanes1;
    monitor = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset values first, then random traffic
    forward_traffic = 1'b1;
    for (int unsigned access = 0; access < Accesses + 'h1A; access += 1) begin
      @(negedge clk);
      reg_write = 1'b0;
      reg_read = 1'b0;
      occupancy = (TagWidth + 1)'($urandom_range(32));
      settling = 1'($urandom);
      aligned = 1'($urandom);
      active_lanes = nd_lane_code_e'($urandom_range(2));
      input_lock = Inputs'($urandom);
      input_forwarding = Inputs'($urandom);
      foreach (monitor[counter]) monitor[counter] = $urandom;
      op_ready = ($urandom_range(3) != 0);
      readback_pop = readback_valid && ($urandom_range(3) != 0);
      if (access < 'h1A) begin
        address  = int'(access);
        reg_read = 1'b1;
      end else begin
        address   = random_address();
        reg_read  = ($urandom_range(1) == 0);
        reg_write = !reg_read;
      end
      data = random_data();
      reg_addr = RegAddrWidth'(address);
      reg_wdata = data;

      // Decoded strobes
      #0.1;
      check(matrix_ready == !reg_read, "matrix ready beside a register read");
      check(timing_write == (reg_write && (address == 'h01 || address == 'h02)), $sformatf(
            "timing write strobe %b at address %h", timing_write, address));
      check(mask_reload == (reg_write && (address == 'h0E || address == 'h0F)), $sformatf(
            "mask reload strobe %b at address %h", mask_reload, address));
      check(monitor_clear == (reg_write && address == 'h16 && data[0]), $sformatf(
            "monitor clear strobe %b at address %h", monitor_clear, address));

      if (reg_read) begin
        entry.source = SourceRegister;
        entry.address = ReadbackAddrWidth'(address);
        entry.data = expected_read(address);
        readbacks[0].push_back(entry);
      end else begin
        note_write(address, data);
      end

      // Commands come one a symbol period, so the queues never fill
      @(negedge clk);
      reg_write = 1'b0;
      reg_read = 1'b0;
      op_ready = 1'b1;
      readback_pop = readback_valid;
      repeat ($urandom_range(1)) @(negedge clk);
      readback_pop = readback_valid;
    end

    // Reads on both sides of the edges of each matrix, with every column
    // enabled, so that the enable bits of absent columns are set
    reg_read = 1'b0;
    op_ready = 1'b1;
    for (int register = 'h09; register <= 'h0C; register++) write_register(register, 16'hFFFF);
    read_core(49, 47);
    read_core(50, 47);
    read_core(49, 48);
    read_core(63, 63);
    read_core(1, 1);
    read_core(2, 1);
    read_core(1, 2);
    read_pixel(383, 199, 1'b0);
    read_pixel(384, 199, 1'b0);
    read_pixel(383, 200, 1'b1);
    read_pixel(511, 255, 1'b0);
    read_pixel(15, 7, 1'b0);
    read_pixel(16, 7, 1'b1);
    read_pixel(15, 8, 1'b0);

    // Column 1 disabled, which both matrices hold
    write_register('h09, 16'hFFFD);
    read_core(1, 0);
    read_core(0, 1);
    read_pixel(3, 5, 1'b0);
    read_pixel(3, 3, 1'b0);

    // Drain
    forward_traffic = 1'b0;
    reg_write = 1'b0;
    reg_read = 1'b0;
    op_ready = 1'b1;
    repeat (40) begin
      @(negedge clk);
      readback_pop = readback_valid;
    end
    readback_pop = 1'b0;

    check(forward_valid == '0, "entries of the inputs never taken");
    foreach (readbacks[origin]) begin
      check(readbacks[origin].size() == 0, $sformatf(
            "%0d readbacks of origin %0d never came", readbacks[origin].size(), origin));
    end
    for (int size = 0; size < Sizes; size++) begin
      check(ops[size].size() == 0, $sformatf(
            "block %0d: %0d operations never came", size, ops[size].size()));
      check(dropped_read_cycles[size].size() == 0 && dropped_counts[size] == dropped_reads[size],
            $sformatf(
            "block %0d: %0d reads dropped, %0d counted",
            size,
            dropped_reads[size],
            dropped_counts[size]
            ));
      check(dropped_reads[size] > outside_reads[size][0] + outside_reads[size][1], $sformatf(
            "block %0d: no read of a disabled column", size));
      check(outside_reads[size][0] > 0 && outside_reads[size][1] > 0, $sformatf(
            "block %0d: %0d pixel and %0d counter reads outside the matrix",
            size,
            outside_reads[size][0],
            outside_reads[size][1]
            ));
    end
    foreach (counter_reads[index]) begin
      check(counter_reads[index] > 0, $sformatf("no core counter read with code %0d", index));
    end

    // Readback queue overflow
    // With nothing popped, the queue takes exactly its 16 entries and drops
    // the reads after them.
    overflow = 1'b1;
    for (int unsigned read = 0; read < ReadbackEntries + 4; read++) begin
      @(negedge clk);
      address  = int'($urandom_range('h11, 'h01));
      reg_read = 1'b1;
      reg_addr = RegAddrWidth'(address);
      #0.1;
      check(readback_dropped == (read >= ReadbackEntries), $sformatf(
            "read %0d of a full queue: dropped %b", read, readback_dropped));
      if (read < ReadbackEntries) begin
        entry.source = SourceRegister;
        entry.address = ReadbackAddrWidth'(address);
        entry.data = expected_read(address);
        readbacks[0].push_back(entry);
      end
      @(negedge clk);
      reg_read = 1'b0;
    end

    // An entry of every input, taken into the full queue and dropped
    forward_into_full = 1'b1;
    @(negedge clk);
    for (int index = 0; index < Inputs; index++) begin
      forward_valid[index] = 1'b1;
      forward_entry[index] = nd_readback_t'({$urandom, $urandom});
    end
    repeat (2 * Inputs) @(negedge clk);
    check(forward_valid == '0 && forward_drops == Inputs, $sformatf(
          "full queue: inputs %b still waiting, %0d of %0d entries dropped",
          forward_valid,
          forward_drops,
          Inputs
          ));
    forward_into_full = 1'b0;
    overflow = 1'b0;
    repeat (2 * ReadbackEntries + 4) begin
      @(negedge clk);
      readback_pop = readback_valid;
    end
    readback_pop = 1'b0;
    check(
        readbacks[0].size() == 0 && !readback_valid, $sformatf(
        "after the overflow %0d readbacks never came, valid %b", readbacks[0].size(), readback_valid
        ));
    foreach (substitutions[index]) begin
      check(substitutions[index] > 0, $sformatf("substituted value %0d never held", index));
    end
    check(readback_checks > Accesses / 4 && op_checks + dropped_reads[0] > Accesses / 40, $sformatf(
          "only %0d readbacks and %0d operations checked",
          readback_checks,
          op_checks + dropped_reads[0]
          ));
    check(forward_checks > Accesses / 4, $sformatf(
          "only %0d forwarded readbacks checked", forward_checks));
    $display(
        "%0d checks, %0d readbacks (%0d forwarded), %0d operations, %0d and %0d dropped reads (%0d and %0d outside), %0d errors",
        checks, readback_checks, forward_checks, op_checks, dropped_reads[0], dropped_reads[1],
        outside_reads[0][0] + outside_reads[0][1], outside_reads[1][0] + outside_reads[1][1],
        errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
