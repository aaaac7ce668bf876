// =============================================================================
// tb_secded.sv : every single and double flip of SECDED codewords
// =============================================================================

module tb_secded;

  // Common word widths and the widths of the RAM wrapper instances in the block
  localparam int unsigned LANES = 16;
  localparam int unsigned LANE_DATA_W[LANES] = '{
      1,
      7,
      8,
      9,
      16,
      17,
      20,
      21,
      24,
      32,
      39,
      40,
      46,
      48,
      57,
      64
  };

  // Check widths of a Hsiao code with these data widths
  localparam int unsigned LANE_CHECK_W[LANES] = '{3, 5, 5, 5, 6, 6, 6, 6, 6, 7, 7, 7, 7, 7, 7, 8};

  localparam int unsigned ROUNDS = 2;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned TIME_LIMIT = 10_000_000;

  wire [31:0] lane_passed[LANES];
  wire [31:0] lane_failed[LANES];
  wire        lane_done  [LANES];

  // ===========================================================================
  // Lanes
  // ===========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned DATA_W = LANE_DATA_W[lane];
    localparam int unsigned CHECK_W = LANE_CHECK_W[lane];
    localparam int unsigned CODE_W = DATA_W + CHECK_W;
    localparam int unsigned SYNDROMES = 2 ** CHECK_W;

    logic        [ DATA_W-1:0] data;
    logic        [ DATA_W-1:0] encoder_data;
    logic        [CHECK_W-1:0] check;
    logic        [ CODE_W-1:0] received;
    logic        [ DATA_W-1:0] decoded;
    logic                      corrected;
    logic                      uncorrectable;
    logic        [CHECK_W-1:0] syndrome;

    int unsigned               passed;
    int unsigned               failed;
    bit                        done;
    logic        [CHECK_W-1:0] flip_syndrome [CODE_W];

    gdb_secded_encode #(
        .DATA_W(DATA_W)
    ) u_encode (
        .i_data (encoder_data),
        .o_check(check)
    );

    gdb_secded_decode #(
        .DATA_W(DATA_W)
    ) u_decode (
        .i_data         (received[DATA_W-1:0]),
        .i_check        (received[CODE_W-1:DATA_W]),
        .o_data         (decoded),
        .o_corrected    (corrected),
        .o_uncorrectable(uncorrectable),
        .o_syndrome     (syndrome)
    );

    function automatic void check_that(input bit ok, input string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (failed <= REPORT_LIMIT) begin
          $display("ERROR width %0d: %s", DATA_W, what);
        end
      end
    endfunction

    function automatic logic [DATA_W-1:0] random_data();
      logic [63:0] value;
      value = {$urandom, $urandom};
      return DATA_W'(value);
    endfunction

    function automatic int unsigned weight(input logic [CHECK_W-1:0] value);
      return $countones(value);
    endfunction

    function automatic int unsigned binomial(input int unsigned n, input int unsigned k);
      longint unsigned result;
      result = 1;
      for (int unsigned step = 1; step <= k; step++) begin
        result = result * (n - k + step) / step;
      end
      return int'(result);
    endfunction

    // Encodes new data and sends the codeword with the flips given
    task automatic send(input logic [DATA_W-1:0] value, input logic [CODE_W-1:0] flips);
      data = value;
      encoder_data = value;
      #1;
      received = {check, data} ^ flips;
      #1;
    endtask

    // Drives the decoder with a word of zero data and check bits equal to
    // the syndrome wanted
    task automatic send_syndrome(input logic [CHECK_W-1:0] value);
      received = {value, DATA_W'(0)};
      #1;
    endtask

    initial begin
      logic [CODE_W-1:0] flips;
      int unsigned load[CHECK_W];
      int unsigned count_of_weight[CHECK_W+1];
      int unsigned top_weight;
      int unsigned spread_low;
      int unsigned spread_high;
      int matched;

      passed = 0;
      failed = 0;
      done = 1'b0;
      encoder_data = '0;
      received = '0;

      // Check width and zero word
      check_that($bits(check) == CHECK_W, $sformatf(
                 "%0d check bits, expected %0d", $bits(check), CHECK_W));
      send('0, '0);
      check_that(check == '0, $sformatf("zero data encodes to %0h", check));

      for (int unsigned round = 0; round < ROUNDS; round++) begin
        // No flip, with all zeros and all ones among the data
        send('1, '0);
        check_that(decoded == data && !corrected && !uncorrectable && syndrome == '0, $sformatf(
                   "all ones: data %0h syndrome %0h flags %0b%0b",
                   decoded,
                   syndrome,
                   corrected,
                   uncorrectable
                   ));
        send(random_data(), '0);
        check_that(decoded == data && !corrected && !uncorrectable && syndrome == '0, $sformatf(
                   "no flip: data %0h for %0h, syndrome %0h flags %0b%0b",
                   decoded,
                   data,
                   syndrome,
                   corrected,
                   uncorrectable
                   ));

        // Every single flip
        for (int unsigned first = 0; first < CODE_W; first++) begin
          flips = CODE_W'(1) << first;
          send(random_data(), flips);
          check_that(decoded == data, $sformatf("flip %0d: data %0h for %0h", first, decoded, data
                     ));
          check_that(corrected && !uncorrectable, $sformatf(
                     "flip %0d: flags %0b%0b", first, corrected, uncorrectable));
          if (round == 0) begin
            flip_syndrome[first] = syndrome;
          end else begin
            check_that(syndrome == flip_syndrome[first], $sformatf(
                       "flip %0d: syndrome %0h, earlier %0h", first, syndrome, flip_syndrome[first]
                       ));
          end
        end

        // Every pair of flips
        for (int unsigned first = 0; first < CODE_W; first++) begin
          for (int unsigned second = first + 1; second < CODE_W; second++) begin
            flips = (CODE_W'(1) << first) | (CODE_W'(1) << second);
            send(random_data(), flips);
            check_that(uncorrectable && !corrected, $sformatf(
                       "flips %0d and %0d: flags %0b%0b", first, second, corrected, uncorrectable));
            check_that(syndrome == (flip_syndrome[first] ^ flip_syndrome[second]), $sformatf(
                       "flips %0d and %0d: syndrome %0h", first, second, syndrome));
          end
        end
      end

      // Columns: odd weights of three and up for data, weight one for check
      // bits, all distinct, lighter classes used up before heavier ones
      for (int unsigned row = 0; row < CHECK_W; row++) begin
        load[row] = 0;
      end
      for (int unsigned class_weight = 0; class_weight <= CHECK_W; class_weight++) begin
        count_of_weight[class_weight] = 0;
      end
      top_weight = 0;
      for (int unsigned position = 0; position < CODE_W; position++) begin
        if (position < DATA_W) begin
          check_that((weight(flip_syndrome[position]) >= 3) && (weight(flip_syndrome[position]
                     ) % 2 == 1), $sformatf(
                     "data column %0d is %0h", position, flip_syndrome[position]));
          count_of_weight[weight(flip_syndrome[position])]++;
          if (weight(flip_syndrome[position]) > top_weight) begin
            top_weight = weight(flip_syndrome[position]);
          end
          for (int unsigned row = 0; row < CHECK_W; row++) begin
            load[row] += int'(flip_syndrome[position][row]);
          end
        end else begin
          check_that(flip_syndrome[position] == CHECK_W'(1) << (position - DATA_W), $sformatf(
                     "check column %0d is %0h", position - DATA_W, flip_syndrome[position]));
        end
        for (int unsigned other = 0; other < position; other++) begin
          check_that(flip_syndrome[other] != flip_syndrome[position], $sformatf(
                     "columns %0d and %0d are both %0h", other, position, flip_syndrome[position]));
        end
      end
      for (int unsigned class_weight = 3; class_weight < top_weight; class_weight += 2) begin
        check_that(count_of_weight[class_weight] == binomial(CHECK_W, class_weight), $sformatf(
                   "%0d columns of weight %0d below the top weight %0d",
                   count_of_weight[class_weight],
                   class_weight,
                   top_weight
                   ));
      end

      // Rows balanced to within one bit
      spread_low  = DATA_W;
      spread_high = 0;
      for (int unsigned row = 0; row < CHECK_W; row++) begin
        spread_low  = (load[row] < spread_low) ? load[row] : spread_low;
        spread_high = (load[row] > spread_high) ? load[row] : spread_high;
      end
      check_that(spread_high - spread_low <= 1, $sformatf(
                 "rows carry %0d to %0d data bits", spread_low, spread_high));

      // Every syndrome: corrected where it names a column, flagged otherwise
      for (int unsigned value = 0; value < SYNDROMES; value++) begin
        send_syndrome(CHECK_W'(value));
        matched = -1;
        for (int unsigned position = 0; position < CODE_W; position++) begin
          if (flip_syndrome[position] == CHECK_W'(value)) begin
            matched = position;
          end
        end
        check_that(syndrome == CHECK_W'(value), $sformatf(
                   "syndrome %0h read back as %0h", value, syndrome));
        if (value == 0) begin
          check_that(!corrected && !uncorrectable && decoded == '0, "zero syndrome flagged");
        end else if (matched >= 0) begin
          check_that(
              corrected && !uncorrectable && (decoded == ((matched < DATA_W) ?
                     (DATA_W'(1) << matched) : '0)),
              $sformatf(
              "syndrome %0h of position %0d: data %0h flags %0b%0b",
              value,
              matched,
              decoded,
              corrected,
              uncorrectable
              ));
        end else begin
          check_that(uncorrectable && !corrected && decoded == '0, $sformatf(
                     "syndrome %0h of no column: data %0h flags %0b%0b",
                     value,
                     decoded,
                     corrected,
                     uncorrectable
                     ));
        end
      end

      done = 1'b1;
    end

    assign lane_passed[lane] = passed;
    assign lane_failed[lane] = failed;
    assign lane_done[lane]   = done;
  end

  // ===========================================================================
  // End of test
  // ===========================================================================

  initial begin
    int unsigned passed;
    int unsigned failed;
    bit all_done;
    all_done = 1'b0;
    fork
      begin
        while (!all_done) begin
          #1;
          all_done = 1'b1;
          for (int lane = 0; lane < LANES; lane++) begin
            all_done &= lane_done[lane];
          end
        end
      end
      begin
        #(TIME_LIMIT);
      end
    join_any
    passed = 0;
    failed = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      passed += lane_passed[lane];
      failed += lane_failed[lane];
      if (!lane_done[lane]) begin
        $display("ERROR watchdog expired before width %0d finished", LANE_DATA_W[lane]);
        failed++;
      end
    end
    $display("tb_secded: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_secded failed");
    end
    $finish;
  end

endmodule
