// Column rule of the Hsiao SECDED codes, shared by encoder and decoder.
package bt_ecc_pkg;

  // SECDED
  localparam int SECDED_MAX_CHECK_W = 9;
  localparam int SECDED_MAX_DATA_W = (1 << (SECDED_MAX_CHECK_W - 1)) - SECDED_MAX_CHECK_W;

  typedef logic [SECDED_MAX_DATA_W-1:0][SECDED_MAX_CHECK_W-1:0] secded_columns_t;

  // Data bit i takes the i-th odd-weight column of weight three or more, in order of
  // weight and then of value. The weight-one columns belong to the check bits.
  function automatic secded_columns_t secded_columns(input int data_w, input int check_w);
    secded_columns_t columns;
    int count;
    columns = '0;
    count   = 0;
    for (int weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        if ($countones(value) == weight && count < data_w) begin
          columns[count] = SECDED_MAX_CHECK_W'(value);
          count++;
        end
      end
    end
    return columns;
  endfunction

endpackage
