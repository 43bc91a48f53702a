module tb_gdv_ram_map;

  localparam int unsigned CYCLES = 20_000;
  localparam int unsigned MIN_CHECKS = 1_000;
  localparam int unsigned NUM_1R1W = 4;
  localparam int unsigned NUM_SP = 3;

  // wbuf shape, tracker shape, odd depth over two rows, flops
  localparam int unsigned WIDTH_1R1W[NUM_1R1W] = '{576, 60, 40, 32};
  localparam int unsigned DEPTH_1R1W[NUM_1R1W] = '{64, 256, 200, 64};

  // read buffer bank, two rows of padded columns, flops
  localparam int unsigned WIDTH_SP[NUM_SP] = '{512, 300, 64};
  localparam int unsigned DEPTH_SP[NUM_SP] = '{256, 512, 32};

  logic        clk;
  logic        running;
  int unsigned cycle;
  int unsigned errors_1r1w[NUM_1R1W];
  int unsigned checks_1r1w[NUM_1R1W];
  int unsigned errors_sp  [  NUM_SP];
  int unsigned checks_sp  [  NUM_SP];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // 1r1w pairs
  for (genvar i = 0; i < NUM_1R1W; i++) begin : g_1r1w
    localparam int unsigned WIDTH = WIDTH_1R1W[i];
    localparam int unsigned DEPTH = DEPTH_1R1W[i];
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    localparam int unsigned DATA_WORDS = (WIDTH + 31) / 32;

    logic              wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [ WIDTH-1:0] wr_data;
    logic              rd_en;
    logic [ADDR_W-1:0] rd_addr;
    logic [ WIDTH-1:0] model_rd_data;
    logic [ WIDTH-1:0] mapped_rd_data;
    logic              written_q      [DEPTH];
    logic              check_q;
    logic [ADDR_W-1:0] check_addr_q;

    gdv_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_model (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(model_rd_data)
    );

    gdv_ram_1r1w_tiled #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_mapped (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(mapped_rd_data)
    );

    initial begin
      wr_en   = 1'b0;
      rd_en   = 1'b0;
      check_q = 1'b0;
      for (int a = 0; a < DEPTH; a++) begin
        written_q[a] = 1'b0;
      end
      errors_1r1w[i] = 0;
      checks_1r1w[i] = 0;
    end

    // stimulus, changed after the rising edge
    always @(posedge clk) begin
      logic              next_wr_en;
      logic [ADDR_W-1:0] next_wr_addr;
      logic              next_rd_en;
      logic [ADDR_W-1:0] next_rd_addr;
      logic [DATA_WORDS*32-1:0] next_wr_data;

      if (wr_en) begin
        written_q[wr_addr] <= 1'b1;
      end
      check_q      <= rd_en && written_q[rd_addr] && !(wr_en && (wr_addr == rd_addr));
      check_addr_q <= rd_addr;

      next_wr_en   = running && ($urandom_range(99) < 60);
      next_wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      next_rd_en   = running && ($urandom_range(99) < 60);
      next_rd_addr = ADDR_W'($urandom_range(DEPTH - 1));

      // a read of the row written in the same cycle is undefined on the macros
      if (next_wr_en && next_rd_en && (next_wr_addr == next_rd_addr)) begin
        next_rd_en = 1'b0;
      end

      wr_en   <= next_wr_en;
      wr_addr <= next_wr_addr;
      rd_en   <= next_rd_en;
      rd_addr <= next_rd_addr;

      // Fill whole words and truncate once. Verilator turns a word loop into one random fill of the variable
      // and leaves the bits above WIDTH set, which then fail the compare against the model.
      for (int w = 0; w < DATA_WORDS; w++) begin
        next_wr_data[w*32+:32] = $urandom();
      end
      wr_data <= WIDTH'(next_wr_data);
    end

    // compare on the cycle after each read
    always @(negedge clk) begin
      if (check_q) begin
        checks_1r1w[i] <= checks_1r1w[i] + 1;
        if ($isunknown(mapped_rd_data) || (mapped_rd_data !== model_rd_data)) begin
          errors_1r1w[i] <= errors_1r1w[i] + 1;
          $display("ERROR: 1r1w %0dx%0d cycle %0d addr %0d: mapped %h, model %h", WIDTH, DEPTH,
                   cycle, check_addr_q, mapped_rd_data, model_rd_data);
        end
      end
    end
  end

  // single-port pairs
  for (genvar i = 0; i < NUM_SP; i++) begin : g_sp
    localparam int unsigned WIDTH = WIDTH_SP[i];
    localparam int unsigned DEPTH = DEPTH_SP[i];
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    localparam int unsigned DATA_WORDS = (WIDTH + 31) / 32;

    logic              en;
    logic              wr_en;
    logic [ADDR_W-1:0] addr;
    logic [ WIDTH-1:0] wr_data;
    logic [ WIDTH-1:0] model_rd_data;
    logic [ WIDTH-1:0] mapped_rd_data;
    logic              written_q      [DEPTH];
    logic              check_q;
    logic [ADDR_W-1:0] check_addr_q;

    gdv_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_model (
        .clk    (clk),
        .en     (en),
        .wr_en  (wr_en),
        .addr   (addr),
        .wr_data(wr_data),
        .rd_data(model_rd_data)
    );

    gdv_ram_sp_tiled #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_mapped (
        .clk    (clk),
        .en     (en),
        .wr_en  (wr_en),
        .addr   (addr),
        .wr_data(wr_data),
        .rd_data(mapped_rd_data)
    );

    initial begin
      en      = 1'b0;
      wr_en   = 1'b0;
      check_q = 1'b0;
      for (int a = 0; a < DEPTH; a++) begin
        written_q[a] = 1'b0;
      end
      errors_sp[i] = 0;
      checks_sp[i] = 0;
    end

    always @(posedge clk) begin
      logic [DATA_WORDS*32-1:0] next_wr_data;

      if (en && wr_en) begin
        written_q[addr] <= 1'b1;
      end
      check_q      <= en && !wr_en && written_q[addr];
      check_addr_q <= addr;

      en           <= running && ($urandom_range(99) < 80);
      wr_en        <= 1'($urandom_range(1));
      addr         <= ADDR_W'($urandom_range(DEPTH - 1));
      for (int w = 0; w < DATA_WORDS; w++) begin
        next_wr_data[w*32+:32] = $urandom();
      end
      wr_data <= WIDTH'(next_wr_data);
    end

    always @(negedge clk) begin
      if (check_q) begin
        checks_sp[i] <= checks_sp[i] + 1;
        if ($isunknown(mapped_rd_data) || (mapped_rd_data !== model_rd_data)) begin
          errors_sp[i] <= errors_sp[i] + 1;
          $display("ERROR: sp %0dx%0d cycle %0d addr %0d: mapped %h, model %h", WIDTH, DEPTH,
                   cycle, check_addr_q, mapped_rd_data, model_rd_data);
        end
      end
    end
  end

  initial begin
    int unsigned seed;
    int unsigned errors;
    int unsigned fewest_checks;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("seed %0d", seed);
    cycle   = 0;
    running = 1'b1;

    repeat (CYCLES) @(posedge clk);
    running = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    #1;

    // totals
    errors = 0;
    fewest_checks = CYCLES;
    for (int i = 0; i < NUM_1R1W; i++) begin
      $display("1r1w %0dx%0d: %0d reads checked, %0d errors", WIDTH_1R1W[i], DEPTH_1R1W[i],
               checks_1r1w[i], errors_1r1w[i]);
      errors += errors_1r1w[i];
      fewest_checks = (checks_1r1w[i] < fewest_checks) ? checks_1r1w[i] : fewest_checks;
    end
    for (int i = 0; i < NUM_SP; i++) begin
      $display("sp %0dx%0d: %0d reads checked, %0d errors", WIDTH_SP[i], DEPTH_SP[i], checks_sp[i],
               errors_sp[i]);
      errors += errors_sp[i];
      fewest_checks = (checks_sp[i] < fewest_checks) ? checks_sp[i] : fewest_checks;
    end

    if (errors != 0) begin
      $display("TEST FAILED: %0d read mismatches", errors);
      $fatal(1);
    end
    if (fewest_checks < MIN_CHECKS) begin
      $display("TEST FAILED: only %0d reads checked on one pair", fewest_checks);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
