module tb_secded;
  import msa_ecc_pkg::*;

  localparam int unsigned WORD_W = MSA_ECC_DATA_W + MSA_ECC_CHECK_W;
  localparam int unsigned CLEAN_WORDS = 20_000;
  localparam int unsigned LINEARITY_PAIRS = 5_000;
  localparam int unsigned SINGLE_WORDS = 200;
  localparam int unsigned EXHAUSTIVE_DOUBLE_WORDS = 3;
  localparam int unsigned RANDOM_DOUBLES = 100_000;
  localparam int unsigned REGISTERED_VECTORS = 5_000;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic           clk;
  logic           rst_n;
  logic           in_valid;
  msa_ecc_data_t  enc_data;
  msa_ecc_check_t enc_check;
  msa_ecc_data_t  dec_data;
  msa_ecc_check_t dec_check;
  msa_ecc_data_t  dec_data_out;
  logic           dec_single;
  logic           dec_double;
  msa_ecc_check_t dec_syndrome;
  msa_ecc_data_t  reg_data_out;
  logic           reg_single;
  logic           reg_double;
  msa_ecc_check_t reg_syndrome;

  msa_secded_enc #(
      .OUTPUT_REG(1'b0)
  ) u_enc (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(1'b1),
      .data    (enc_data),
      .check   (enc_check)
  );

  msa_secded_dec #(
      .OUTPUT_REG(1'b0)
  ) u_dec (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(1'b1),
      .data    (dec_data),
      .check   (dec_check),
      .data_out(dec_data_out),
      .single  (dec_single),
      .double  (dec_double),
      .syndrome(dec_syndrome)
  );

  msa_secded_dec #(
      .OUTPUT_REG(1'b1)
  ) u_dec_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .data    (dec_data),
      .check   (dec_check),
      .data_out(reg_data_out),
      .single  (reg_single),
      .double  (reg_double),
      .syndrome(reg_syndrome)
  );

  int errors = 0;
  int checks_clean = 0;
  int checks_linear = 0;
  int checks_single = 0;
  int checks_double = 0;
  int checks_poison = 0;
  int checks_registered = 0;
  int cycles = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  function automatic msa_ecc_data_t random_data();
    msa_ecc_data_t value;
    value = {$urandom, $urandom, $urandom};
    case ($urandom_range(
        0, 9
    ))
      0: value = '0;
      1: value = '1;
      2: value = value & {$urandom, $urandom, $urandom};
      default: ;
    endcase
    return value;
  endfunction

  // the encoder is combinational; the decoder reads a separately driven word
  task automatic encode(input msa_ecc_data_t data, output msa_ecc_check_t check);
    enc_data = data;
    #1;
    check = enc_check;
  endtask

  task automatic decode(input logic [WORD_W-1:0] word);
    dec_data  = word[MSA_ECC_DATA_W-1:0];
    dec_check = word[WORD_W-1:MSA_ECC_DATA_W];
    #1;
  endtask

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("%s", what);
  endtask

  // clean words decode unchanged and raise nothing
  task automatic check_clean();
    msa_ecc_data_t  data;
    msa_ecc_check_t check;
    for (int unsigned index = 0; index < CLEAN_WORDS; index++) begin
      data = random_data();
      encode(data, check);
      decode({check, data});
      checks_clean++;
      if (dec_data_out !== data || dec_single !== 1'b0 || dec_double !== 1'b0 ||
          dec_syndrome !== '0) begin
        fail($sformatf(
             "clean word %h/%h: out %h single %b double %b syndrome %h",
             data,
             check,
             dec_data_out,
             dec_single,
             dec_double,
             dec_syndrome
             ));
      end
    end
  endtask

  // The code must be linear for the error checks below to hold for every data word.
  task automatic check_linearity();
    msa_ecc_data_t  first;
    msa_ecc_data_t  second;
    msa_ecc_check_t first_check;
    msa_ecc_check_t second_check;
    msa_ecc_check_t sum_check;
    for (int unsigned index = 0; index < LINEARITY_PAIRS; index++) begin
      first  = random_data();
      second = random_data();
      encode(first, first_check);
      encode(second, second_check);
      encode(first ^ second, sum_check);
      checks_linear++;
      if (sum_check !== (first_check ^ second_check)) begin
        fail($sformatf("encoder not linear for %h and %h", first, second));
      end
    end
    encode('0, sum_check);
    checks_linear++;
    if (sum_check !== '0) fail("zero word has nonzero check bits");
  endtask

  // every single flip, in data or check bits, is corrected and reported
  task automatic check_singles();
    msa_ecc_data_t               data;
    msa_ecc_check_t              check;
    logic           [WORD_W-1:0] word;
    logic           [WORD_W-1:0] flipped;
    msa_ecc_check_t              seen    [WORD_W];
    for (int unsigned index = 0; index < SINGLE_WORDS; index++) begin
      data = random_data();
      encode(data, check);
      word = {check, data};
      for (int unsigned position = 0; position < WORD_W; position++) begin
        flipped = word ^ (WORD_W'(1) << position);
        decode(flipped);
        checks_single++;
        if (dec_data_out !== data || dec_single !== 1'b1 || dec_double !== 1'b0 ||
            dec_syndrome === '0 || dec_syndrome === MSA_ECC_POISON) begin
          fail($sformatf(
               "single flip at %0d of %h: out %h single %b double %b",
               position,
               word,
               dec_data_out,
               dec_single,
               dec_double
               ));
        end
        if (index == 0) seen[position] = dec_syndrome;
        else if (dec_syndrome !== seen[position]) begin
          fail($sformatf("syndrome of bit %0d depends on the data", position));
        end
      end
    end
  endtask

  // every pair of flips is detected and never miscorrected
  task automatic check_double(input logic [WORD_W-1:0] word, input int unsigned first,
                              input int unsigned second);
    logic [WORD_W-1:0] flipped;
    flipped = word ^ (WORD_W'(1) << first) ^ (WORD_W'(1) << second);
    decode(flipped);
    checks_double++;
    if (dec_double !== 1'b1 || dec_single !== 1'b0 || dec_syndrome === MSA_ECC_POISON) begin
      fail($sformatf(
           "double flip at %0d,%0d of %h: single %b double %b",
           first,
           second,
           word,
           dec_single,
           dec_double
           ));
    end
  endtask

  task automatic check_doubles();
    msa_ecc_data_t               data;
    msa_ecc_check_t              check;
    logic           [WORD_W-1:0] word;
    int unsigned                 first;
    int unsigned                 second;
    for (int unsigned index = 0; index < EXHAUSTIVE_DOUBLE_WORDS; index++) begin
      data = random_data();
      encode(data, check);
      word = {check, data};
      for (first = 0; first < WORD_W; first++) begin
        for (second = first + 1; second < WORD_W; second++) check_double(word, first, second);
      end
    end
    for (int unsigned index = 0; index < RANDOM_DOUBLES; index++) begin
      data = random_data();
      encode(data, check);
      first  = $urandom_range(0, WORD_W - 1);
      second = $urandom_range(0, WORD_W - 2);
      if (second >= first) second++;
      check_double({check, data}, first, second);
    end
  endtask

  // poisoned words decode as uncorrectable with the poison syndrome
  task automatic check_poison();
    msa_ecc_data_t  data;
    msa_ecc_check_t check;
    msa_ecc_check_t injected_double;
    for (int unsigned index = 0; index < 1000; index++) begin
      data = random_data();
      encode(data, check);
      decode({check ^ MSA_ECC_POISON, data});
      checks_poison++;
      if (dec_double !== 1'b1 || dec_single !== 1'b0 || dec_syndrome !== MSA_ECC_POISON) begin
        fail($sformatf(
             "poisoned %h: single %b double %b syndrome %h",
             data,
             dec_single,
             dec_double,
             dec_syndrome
             ));
      end
      // a further flip anywhere keeps the word uncorrectable
      for (int unsigned position = 0; position < WORD_W; position++) begin
        decode({check ^ MSA_ECC_POISON, data} ^ (WORD_W'(1) << position));
        checks_poison++;
        if (dec_double !== 1'b1 || dec_single !== 1'b0) begin
          fail($sformatf(
               "poisoned %h with bit %0d flipped: single %b double %b",
               data,
               position,
               dec_single,
               dec_double
               ));
        end
      end
    end

    // the injected double error must not look poisoned
    data = random_data();
    encode(data, check);
    decode({check, data ^ MSA_ECC_DATA_W'(3)});
    injected_double = dec_syndrome;
    checks_poison++;
    if (injected_double === MSA_ECC_POISON) fail("injected double error has the poison syndrome");
  endtask

  // registered decoder: one clock later, and held while in_valid is low
  task automatic check_registered();
    msa_ecc_data_t               data;
    msa_ecc_check_t              check;
    logic           [WORD_W-1:0] word;
    logic                        expected_single;
    logic                        expected_double;
    int unsigned                 kind;
    for (int unsigned index = 0; index < REGISTERED_VECTORS; index++) begin
      data = random_data();
      encode(data, check);
      word = {check, data};
      kind = $urandom_range(0, 2);
      if (kind == 1) word ^= WORD_W'(1) << $urandom_range(0, WORD_W - 1);
      if (kind == 2) word ^= WORD_W'(3) << $urandom_range(0, WORD_W - 2);
      @(negedge clk);
      in_valid = 1'b1;
      dec_data = word[MSA_ECC_DATA_W-1:0];
      dec_check = word[WORD_W-1:MSA_ECC_DATA_W];
      expected_single = kind == 1;
      expected_double = kind == 2;
      @(negedge clk);
      in_valid = 1'b0;
      dec_data = ~dec_data;
      checks_registered++;
      if ((kind != 2 && reg_data_out !== data) || reg_single !== expected_single ||
          reg_double !== expected_double) begin
        fail($sformatf(
             "registered decode of kind %0d: out %h single %b double %b",
             kind,
             reg_data_out,
             reg_single,
             reg_double
             ));
      end
      @(negedge clk);
      checks_registered++;
      if ((kind != 2 && reg_data_out !== data) || reg_single !== expected_single ||
          reg_double !== expected_double) begin
        fail("registered decoder output changed without in_valid");
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    in_valid = 1'b0;
    enc_data = '0;
    dec_data = '0;
    dec_check = '0;
    repeat (4) @(posedge clk);
    #1;
    if (reg_single !== 1'b0 || reg_double !== 1'b0) fail("registered flags not reset");
    rst_n = 1'b1;

    check_clean();
    check_linearity();
    check_singles();
    check_doubles();
    check_poison();
    check_registered();

    $display("clean %0d, linearity %0d, single %0d, double %0d, poison %0d, registered %0d",
             checks_clean, checks_linear, checks_single, checks_double, checks_poison,
             checks_registered);
    $display("errors %0d", errors);
    if (errors == 0 && checks_clean > 0 && checks_linear > 0 && checks_single > 0 &&
        checks_double > 0 && checks_poison > 0 && checks_registered > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
