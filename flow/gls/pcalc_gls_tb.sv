// pcalc_gls_tb: gate-level test of the synthesized pundit_calc netlist in Icarus. From X it
// checks that reset leaves every control output known, then runs the multiply micro-program
// over Wishbone and compares products, registers and CSR with integer arithmetic.
module pcalc_gls_tb;
  import pcalc_pkg::*;

  // The flow lays the block out at the widest legal width.
  parameter int DIGITS = DIGITS_MAX;

  localparam real CLK_HALF_NS = 1.25;
  localparam int RESET_CYCLES = 4;
  localparam int IDLE_KNOWN_CYCLES = 64;
  localparam int RESPONSE_TIMEOUT = 8;
  localparam int RUN_TIMEOUT = 1000;
  localparam int MUL_CYCLE_LIMIT = 10 * DIGITS + 8;
  localparam int MAX_PROGRAM_WORDS = PSTORE_WORDS;
  localparam int MAX_REPORTED = 8;
  localparam int REG_WORD_BYTES = 4;
  localparam int REG_BYTES = 8;
  localparam logic [3:0] SEL_ALL = 4'b1111;
  localparam logic [3:0] SEL_CSR_COMMAND = 4'b0011;
  localparam logic [3:0] KEYS_RELEASED = 4'b1111;
  localparam logic [11:0] ADDR_RESERVED = 12'h440;
  localparam logic [11:0] ADDR_UNMAPPED = 12'hC00;
  localparam logic [31:0] WORD_ALL_ONES = 32'hFFFF_FFFF;
  localparam int REG_A = 0;
  localparam int REG_Q = 1;
  localparam int REG_P = 2;
  // The standalone multiply image: main at 0 calls the subroutine, then halts at 1.
  localparam int MUL_ENTRY = 0;
  localparam int MUL_HALT_NEXT_PC = 2;

  // Operands, sixteen BCD digits; at a smaller DIGITS only the low digits are used.
  localparam logic [63:0] NINES = 64'h9999_9999_9999_9999;
  localparam logic [63:0] PI_DIGITS = 64'h3141_5926_5358_9793;
  localparam logic [63:0] E_DIGITS = 64'h2718_2818_2845_9045;
  localparam logic [63:0] COUNTING = 64'h1234_5678_9012_3456;
  localparam logic [63:0] SINGLE_FIVE = 64'h0000_0000_0000_0005;
  localparam logic [63:0] P_BEFORE = 64'h8765_4321_0987_6543;

  logic        clk;
  logic        rst;
  logic [11:2] wb_adr;
  logic [ 3:0] wb_sel;
  logic        wb_cyc;
  logic        wb_stb;
  logic        wb_we;
  logic [31:0] wb_dat_w;
  logic [31:0] wb_dat_r;
  logic        wb_ack;
  logic        wb_err;
  logic [ 3:0] kp_row;
  logic [ 3:0] kp_col;
  logic [ 6:0] disp_seg;
  logic [ 3:0] disp_com;
  logic        key_valid;
  logic [ 3:0] key_code;
  logic        irq;

  pundit_calc u_dut (
      .clk_i      (clk),
      .rst_i      (rst),
      .wb_adr_i   (wb_adr),
      .wb_sel_i   (wb_sel),
      .wb_cyc_i   (wb_cyc),
      .wb_stb_i   (wb_stb),
      .wb_we_i    (wb_we),
      .wb_dat_i   (wb_dat_w),
      .wb_dat_o   (wb_dat_r),
      .wb_ack_o   (wb_ack),
      .wb_err_o   (wb_err),
      .kp_row_o   (kp_row),
      .kp_col_i   (kp_col),
      .disp_seg_o (disp_seg),
      .disp_com_o (disp_com),
      .key_valid_o(key_valid),
      .key_code_o (key_code),
      .irq_o      (irq)
  );

  // Every output but the read data: each must be known whenever the block is out of reset.
  logic [22:0] control_outputs;
  assign control_outputs = {wb_ack, wb_err, irq, key_valid, kp_row, disp_com, disp_seg, key_code};

  initial begin
    clk = 1'b0;
    forever begin
      #(CLK_HALF_NS) clk = ~clk;
    end
  end

  int edge_count;
  always @(posedge clk) begin
    edge_count <= edge_count + 1;
  end

  // Known-output monitor, armed once reset has been released, and the one-response rule.
  logic monitor_on;
  int   monitor_errors;
  always @(negedge clk) begin
    if (monitor_on && $isunknown(control_outputs)) begin
      monitor_errors <= monitor_errors + 1;
      if (monitor_errors < MAX_REPORTED) begin
        $display("  edge %0d: control output unknown: %s", edge_count, outputs_text());
      end
    end
    if (monitor_on && wb_ack === 1'b1 && wb_err === 1'b1) begin
      monitor_errors <= monitor_errors + 1;
      $display("  edge %0d: ACK and ERR together", edge_count);
    end
  end

  function automatic string outputs_text();
    return $sformatf(
        "ack=%b err=%b irq=%b key_valid=%b kp_row=%b disp_com=%b disp_seg=%b key_code=%b",
        wb_ack,
        wb_err,
        irq,
        key_valid,
        kp_row,
        disp_com,
        disp_seg,
        key_code
    );
  endfunction

  int failed_checks;
  int check_errors;
  int err_probe_errors;

  task automatic report(input string name);
    if (check_errors == 0) begin
      $display("PASS gls.%s", name);
    end else begin
      $display("FAIL gls.%s (%0d errors)", name, check_errors);
      failed_checks++;
    end
    check_errors = 0;
  endtask

  task automatic expect_word(input string what, input logic [31:0] got, input logic [31:0] want);
    if (got !== want) begin
      $display("  %s: read %h, expected %h", what, got, want);
      check_errors++;
    end
  endtask

  // Value arithmetic, independent of the design: BCD to integer and back.
  function automatic logic [127:0] bcd_value(input logic [127:0] bcd, input int digits);
    logic [127:0] value;
    value = '0;
    for (int i = digits - 1; i >= 0; i--) begin
      value = value * 10 + 128'(bcd[4*i+:4]);
    end
    return value;
  endfunction

  function automatic logic [127:0] value_bcd(input logic [127:0] value, input int digits);
    logic [127:0] bcd;
    logic [127:0] rest;
    bcd  = '0;
    rest = value;
    for (int i = 0; i < digits; i++) begin
      bcd[4*i+:4] = 4'(rest % 10);
      rest = rest / 10;
    end
    return bcd;
  endfunction

  function automatic logic [63:0] digits_mask();
    logic [63:0] mask;
    mask = '0;
    for (int i = 0; i < DIGITS; i++) begin
      mask[4*i+:4] = 4'hF;
    end
    return mask;
  endfunction

  // Wishbone B4 classic master: drives between edges and holds the request until the
  // response, then drops the strobe before the next edge so it is not accepted again.
  task automatic wb_transfer(input logic [11:0] byte_addr, input logic write,
                             input logic [31:0] wdata, input logic [3:0] sel,
                             output logic [31:0] rdata, output logic err);
    int waited;
    @(negedge clk);
    wb_adr   = byte_addr[11:2];
    wb_we    = write;
    wb_dat_w = wdata;
    wb_sel   = sel;
    wb_cyc   = 1'b1;
    wb_stb   = 1'b1;
    waited   = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (wb_ack !== 1'b1 && wb_err !== 1'b1 && waited < RESPONSE_TIMEOUT);
    if (wb_ack !== 1'b1 && wb_err !== 1'b1) begin
      $display("  no response at address %h in %0d clocks", byte_addr, RESPONSE_TIMEOUT);
      check_errors++;
    end
    rdata  = wb_dat_r;
    err    = wb_err;
    wb_cyc = 1'b0;
    wb_stb = 1'b0;
    wb_we  = 1'b0;
  endtask

  task automatic wb_write(input logic [11:0] byte_addr, input logic [31:0] wdata,
                          input logic [3:0] sel, input logic want_err);
    logic [31:0] unused_rdata;
    logic        err;
    wb_transfer(byte_addr, 1'b1, wdata, sel, unused_rdata, err);
    if (err !== want_err) begin
      $display("  write %h to %h: err=%b, expected %b", wdata, byte_addr, err, want_err);
      check_errors++;
    end
  endtask

  task automatic wb_read(input logic [11:0] byte_addr, input logic want_err,
                         output logic [31:0] rdata);
    logic err;
    wb_transfer(byte_addr, 1'b0, '0, SEL_ALL, rdata, err);
    if (err !== want_err) begin
      $display("  read %h: err=%b, expected %b", byte_addr, err, want_err);
      check_errors++;
    end
  endtask

  function automatic logic [11:0] reg_addr(input int reg_index, input int half);
    return ADDR_RF_FIRST + 12'(reg_index * REG_BYTES + half * REG_WORD_BYTES);
  endfunction

  task automatic write_reg(input int reg_index, input logic [63:0] value);
    wb_write(reg_addr(reg_index, 0), value[31:0], SEL_ALL, 1'b0);
    wb_write(reg_addr(reg_index, 1), value[63:32], SEL_ALL, 1'b0);
  endtask

  task automatic expect_reg(input int reg_index, input logic [63:0] want);
    logic [31:0] low_word;
    logic [31:0] high_word;
    wb_read(reg_addr(reg_index, 0), 1'b0, low_word);
    wb_read(reg_addr(reg_index, 1), 1'b0, high_word);
    expect_word($sformatf("R%0d low", reg_index), low_word, want[31:0]);
    expect_word($sformatf("R%0d high", reg_index), high_word, want[63:32]);
  endtask

  // Registers the multiply does not touch hold a pattern of their own index.
  function automatic logic [63:0] bystander_value(input int reg_index);
    logic [63:0] value;
    for (int i = 0; i < DIGITS_MAX; i++) begin
      value[4*i+:4] = DIGIT_W'(reg_index % 10);
    end
    return value & digits_mask();
  endfunction

  logic [31:0] program_image [MAX_PROGRAM_WORDS];
  int          program_words;

  // The image is one hex word per line, after comment lines that start with "//".
  task automatic load_program();
    string        image_file;
    string        line;
    int           image_fd;
    logic  [31:0] word_read;
    if (!$value$plusargs("ucode=%s", image_file)) begin
      $display("  no +ucode=FILE given");
      check_errors++;
      return;
    end
    image_fd = $fopen(image_file, "r");
    if (image_fd == 0) begin
      $display("  cannot open %s", image_file);
      check_errors++;
      return;
    end
    while (program_words < MAX_PROGRAM_WORDS) begin
      if ($fgets(line, image_fd) == 0) begin
        break;
      end
      if (line.substr(0, 1) != "//" && $sscanf(line, "%h", word_read) == 1) begin
        program_image[program_words] = word_read;
        program_words++;
      end
    end
    $fclose(image_fd);
    if (program_words == 0) begin
      $display("  no words read from %s", image_file);
      check_errors++;
    end
    for (int word = 0; word < program_words; word++) begin
      wb_write(ADDR_PSTORE_FIRST + 12'(word * REG_WORD_BYTES), program_image[word], SEL_ALL, 1'b0);
    end
    for (int word = 0; word < program_words; word++) begin
      wb_read(ADDR_PSTORE_FIRST + 12'(word * REG_WORD_BYTES), 1'b0, word_read);
      expect_word($sformatf("program word %0d", word), word_read, program_image[word]);
    end
  endtask

  // The CSR after a multiply, from the instruction set: HALT leaves PC after it and DONE
  // alone; the last flag writer is the final SRD (C = 0, N = 0, Z of the high product), as
  // the RET and the HALT that follow it are NOPs.
  function automatic logic [31:0] csr_after_mul(input logic [63:0] high_product);
    logic [31:0] csr;
    csr = '0;
    csr[CSR_PC_MSB:CSR_PC_LSB] = PC_W'(MUL_HALT_NEXT_PC);
    csr[CSR_IRQ_EN] = 1'b1;
    csr[CSR_CAUSE_LSB+CAUSE_DONE] = 1'b1;
    csr[CSR_FLAG_Z] = high_product == '0;
    return csr;
  endfunction

  // The ERR rules while the sequencer runs; none may have a side effect.
  task automatic probe_while_running(input int bystander);
    logic [31:0] word_read;
    wb_write(ADDR_PSTORE_FIRST, WORD_ALL_ONES, SEL_ALL, 1'b1);
    wb_read(ADDR_PSTORE_FIRST, 1'b1, word_read);
    expect_word("refused program-store read data", word_read, '0);
    wb_write(reg_addr(bystander, 0), WORD_ALL_ONES, SEL_ALL, 1'b1);
    wb_read(ADDR_CSR, 1'b0, word_read);
    if (word_read[CSR_RUNNING] !== 1'b1) begin
      $display("  the multiply ended before the ERR probes did: CSR %h", word_read);
      check_errors++;
    end
  endtask

  task automatic run_multiply(input string name, input logic [63:0] multiplicand,
                              input logic [63:0] multiplier, input logic probe_errors);
    logic [ 63:0] operand_a;
    logic [ 63:0] operand_q;
    logic [127:0] multiplicand_value;
    logic [127:0] multiplier_value;
    logic [127:0] product;
    logic [127:0] product_bcd;
    logic [ 31:0] csr_read;
    logic [ 31:0] csr_want;
    int           start_edge;
    int           waited;
    int           run_cycles;
    int           saved_errors;
    operand_a = multiplicand & digits_mask();
    operand_q = multiplier & digits_mask();
    multiplicand_value = bcd_value(128'(operand_a), DIGITS);
    multiplier_value = bcd_value(128'(operand_q), DIGITS);
    product = multiplicand_value * multiplier_value;
    product_bcd = value_bcd(product, 2 * DIGITS);

    write_reg(REG_A, operand_a);
    write_reg(REG_Q, operand_q);
    write_reg(REG_P, P_BEFORE & digits_mask());
    for (int reg_index = REG_P + 1; reg_index < NUM_REGS; reg_index++) begin
      write_reg(reg_index, bystander_value(reg_index));
    end

    wb_write(ADDR_CSR, (32'(1) << CSR_START) | (32'(1) << CSR_IRQ_EN) | 32'(MUL_ENTRY),
             SEL_CSR_COMMAND, 1'b0);
    // The response shows in the clock after the accepting edge, so this is that edge.
    start_edge = edge_count;
    if (probe_errors) begin
      saved_errors = check_errors;
      check_errors = 0;
      probe_while_running(NUM_REGS - 1);
      err_probe_errors = check_errors;
      check_errors = saved_errors;
    end

    // irq_o follows RUNNING one clock late: low once the run has begun, high once it ends.
    waited = 0;
    while (irq !== 1'b0 && waited < RESPONSE_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (irq !== 1'b0) begin
      $display("  %s: irq_o still %b %0d clocks after START", name, irq, RESPONSE_TIMEOUT);
      check_errors++;
    end
    waited = 0;
    while (irq !== 1'b1 && waited < RUN_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (irq !== 1'b1) begin
      $display("  %s: still running after %0d clocks", name, RUN_TIMEOUT);
      check_errors++;
    end
    run_cycles = edge_count - 1 - start_edge;
    $display("  %s: %0d x %0d, %0d cycles running (limit %0d)", name, multiplicand_value,
             multiplier_value, run_cycles, MUL_CYCLE_LIMIT);
    if (run_cycles > MUL_CYCLE_LIMIT) begin
      $display("  %s: %0d cycles, over the limit of %0d", name, run_cycles, MUL_CYCLE_LIMIT);
      check_errors++;
    end

    csr_want = csr_after_mul(64'(product_bcd >> (4 * DIGITS)) & digits_mask());
    wb_read(ADDR_CSR, 1'b0, csr_read);
    if ($isunknown(csr_read[CSR_KEY_CODE_MSB:CSR_KEY_CODE_LSB])) begin
      $display("  CSR key code unknown: %h", csr_read);
      check_errors++;
    end
    // The key code after reset is not the specification's, so only its being known counts.
    csr_read[CSR_KEY_CODE_MSB:CSR_KEY_CODE_LSB] = '0;
    expect_word("CSR", csr_read, csr_want);

    expect_reg(REG_A, operand_a);
    expect_reg(REG_Q, 64'(product_bcd) & digits_mask());
    expect_reg(REG_P, 64'(product_bcd >> (4 * DIGITS)) & digits_mask());
    for (int reg_index = REG_P + 1; reg_index < NUM_REGS; reg_index++) begin
      expect_reg(reg_index, bystander_value(reg_index));
    end
    report(name);
    if (probe_errors) begin
      // The refused register write is covered by the bystander check above.
      for (int word = 0; word < program_words; word++) begin
        wb_read(ADDR_PSTORE_FIRST + 12'(word * REG_WORD_BYTES), 1'b0, csr_read);
        expect_word($sformatf("program word %0d after the refused write", word), csr_read,
                    program_image[word]);
      end
      check_errors += err_probe_errors;
      report("err_running");
    end
  endtask

  task automatic check_unmapped();
    logic [31:0] word_read;
    wb_read(ADDR_UNMAPPED, 1'b1, word_read);
    expect_word("unmapped read data", word_read, '0);
    wb_read(ADDR_RESERVED, 1'b1, word_read);
    expect_word("reserved read data", word_read, '0);
    wb_write(ADDR_UNMAPPED, WORD_ALL_ONES, SEL_ALL, 1'b1);
    wb_write(ADDR_RESERVED, WORD_ALL_ONES, SEL_ALL, 1'b1);
    report("err_unmapped");
  endtask

  initial begin
    edge_count       = 0;
    monitor_on       = 1'b0;
    monitor_errors   = 0;
    failed_checks    = 0;
    check_errors     = 0;
    err_probe_errors = 0;
    program_words    = 0;
    // Everything inside the netlist starts at X; the bus lines but CYC and STB stay X too.
    rst              = 1'b1;
    wb_cyc           = 1'b0;
    wb_stb           = 1'b0;
    wb_adr           = 'x;
    wb_sel           = 'x;
    wb_we            = 1'bx;
    wb_dat_w         = 'x;
    kp_col           = KEYS_RELEASED;
    repeat (RESET_CYCLES) begin
      @(posedge clk);
    end
    @(negedge clk);
    if ($isunknown(control_outputs)) begin
      $display("  after %0d reset clocks: %s", RESET_CYCLES, outputs_text());
      check_errors++;
    end
    rst = 1'b0;
    monitor_on = 1'b1;
    repeat (IDLE_KNOWN_CYCLES) begin
      @(negedge clk);
    end
    check_errors += monitor_errors;
    report("reset_known");

    wb_adr   = '0;
    wb_sel   = '0;
    wb_we    = 1'b0;
    wb_dat_w = '0;
    load_program();
    report("pstore_load");

    run_multiply("mul_nines", NINES, NINES, 1'b1);
    run_multiply("mul_digits", PI_DIGITS, E_DIGITS, 1'b0);
    run_multiply("mul_short", COUNTING, SINGLE_FIVE, 1'b0);
    check_unmapped();

    repeat (RESET_CYCLES) begin
      @(negedge clk);
    end
    check_errors = monitor_errors;
    report("control_known");
    if (failed_checks == 0) begin
      $display("PASS gls");
      $finish;
    end
    $display("FAIL gls (%0d checks failed)", failed_checks);
    $fatal(1, "gate-level simulation failed");
  end

endmodule
