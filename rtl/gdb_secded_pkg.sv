// =============================================================================
// gdb_secded_pkg.sv : Hsiao SECDED check width and columns
// =============================================================================

package gdb_secded_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned MAX_DATA_W = 64;
  localparam int unsigned MAX_CHECK_W = 8;
  localparam int unsigned MAX_COLUMNS = 2 ** MAX_CHECK_W;
  localparam int unsigned MIN_CHECK_W = 3;
  localparam int unsigned MIN_WEIGHT = 3;

  typedef logic [MAX_CHECK_W-1:0] column_t;
  typedef column_t [MAX_DATA_W-1:0] columns_t;

  // ===========================================================================
  // Column classes
  // ===========================================================================

  function automatic int unsigned column_weight(column_t column);
    int unsigned weight;
    weight = 0;
    for (int unsigned bit_index = 0; bit_index < MAX_CHECK_W; bit_index++) begin
      weight += int'(column[bit_index]);
    end
    return weight;
  endfunction

  // Data columns available to r check bits: the 2^(r-1) columns of odd
  // weight less the r columns of weight one
  function automatic int unsigned odd_columns(int unsigned check_w);
    return 2 ** (check_w - 1) - check_w;
  endfunction

  // ===========================================================================
  // Check width
  // ===========================================================================

  // Least r whose odd columns hold the data (3 for 1 bit, 8 for 58 to 64)
  function automatic int unsigned check_width(int unsigned data_w);
    for (int unsigned check_w = MIN_CHECK_W; check_w <= MAX_CHECK_W; check_w++) begin
      if (odd_columns(check_w) >= data_w) begin
        return check_w;
      end
    end
    return MAX_CHECK_W;
  endfunction

  // ===========================================================================
  // Data columns
  // ===========================================================================

  // Every class below the last weight used is taken whole, which loads all
  // rows alike. The last class is filled greedily, each step taking the
  // column whose rows carry the least load so far. When more than half of
  // that class is needed, the columns left out are chosen that way instead,
  // because the direct choice leaves one row two ahead at 28 data bits.
  // Columns are then numbered by weight and value, least first.
  function automatic columns_t data_columns(int unsigned data_w);
    columns_t columns;
    int unsigned check_w;
    int unsigned weight[MAX_COLUMNS];
    int unsigned class_count[MAX_CHECK_W+1];
    int unsigned last_weight;
    int unsigned taken;
    int unsigned needed;
    bit choose_taken;
    int unsigned picks;
    int unsigned load[MAX_CHECK_W];
    bit picked[MAX_COLUMNS];
    bit found;
    int unsigned best;
    int unsigned best_cost;
    int unsigned cost;
    int unsigned index;

    check_w = check_width(data_w);
    columns = '0;

    // Weights of the columns of r bits
    for (int unsigned class_weight = 0; class_weight <= MAX_CHECK_W; class_weight++) begin
      class_count[class_weight] = 0;
    end
    for (int unsigned value = 0; value < MAX_COLUMNS; value++) begin
      weight[value] = column_weight(column_t'(value));
      picked[value] = 1'b0;
      if (value < 2 ** check_w) begin
        class_count[weight[value]]++;
      end
    end

    // Last weight class
    last_weight = MIN_WEIGHT;
    taken = 0;
    for (int unsigned class_weight = MIN_WEIGHT; class_weight <= check_w; class_weight += 2) begin
      if (taken + class_count[class_weight] < data_w) begin
        taken += class_count[class_weight];
        last_weight = class_weight + 2;
      end else begin
        break;
      end
    end
    needed = (data_w > taken) ? data_w - taken : 0;
    choose_taken = (2 * needed <= class_count[last_weight]);
    picks = choose_taken ? needed : class_count[last_weight] - needed;

    // Greedy pick inside the last class
    for (int unsigned row = 0; row < MAX_CHECK_W; row++) begin
      load[row] = 0;
    end
    for (int unsigned pick = 0; pick < picks; pick++) begin
      found = 1'b0;
      best = 0;
      best_cost = 0;
      for (int unsigned value = 1; value < 2 ** check_w; value++) begin
        if (!picked[value] && (weight[value] == last_weight)) begin
          cost = 0;
          for (int unsigned row = 0; row < check_w; row++) begin
            if (value[row]) begin
              cost += load[row];
            end
          end
          if (!found || (cost < best_cost)) begin
            found = 1'b1;
            best = value;
            best_cost = cost;
          end
        end
      end
      picked[best] = 1'b1;
      for (int unsigned row = 0; row < check_w; row++) begin
        if (best[row]) begin
          load[row]++;
        end
      end
    end

    // Numbering
    index = 0;
    for (int unsigned class_weight = MIN_WEIGHT; class_weight <= check_w; class_weight += 2) begin
      for (int unsigned value = 1; value < 2 ** check_w; value++) begin
        if ((weight[value] == class_weight) && (index < data_w) && (index < MAX_DATA_W) &&
            ((class_weight < last_weight) || (picked[value] == choose_taken))) begin
          columns[index] = column_t'(value);
          index++;
        end
      end
    end
    return columns;
  endfunction

  // ===========================================================================
  // Column checks
  // ===========================================================================

  // Every data column must have odd weight of three or more inside the check
  // width, and no two may be equal, for single errors to be located and
  // double errors to be told from them.
  function automatic bit columns_valid(int unsigned data_w);
    columns_t columns;
    int unsigned check_w;
    int unsigned weight;
    bit valid;
    columns = data_columns(data_w);
    check_w = check_width(data_w);
    valid   = (data_w >= 1) && (data_w <= MAX_DATA_W) && (odd_columns(check_w) >= data_w);
    for (int unsigned column = 0; column < MAX_DATA_W; column++) begin
      if (column < data_w) begin
        weight = column_weight(columns[column]);
        valid &= (weight >= MIN_WEIGHT) && (weight % 2 == 1);
        valid &= (columns[column] >> check_w) == '0;
        for (int unsigned other = 0; other < column; other++) begin
          valid &= (columns[other] != columns[column]);
        end
      end
    end
    return valid;
  endfunction

endpackage
