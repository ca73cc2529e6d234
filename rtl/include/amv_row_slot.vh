// Window row slot
// Included inside module bodies that define ROWS and ROW_W, after ROW_W.

// Slot of a row in the window, row mod 48, or the low bits of the row for a smaller power-of-two
// window. The bits above the low four are taken mod 3 from the sum of their base-4 digits.
function automatic [5:0] amv_row_slot;
  input [ROW_W-1:0] row;
  reg [3:0] digit_sum;
  reg [1:0] high_mod3;
  integer digit;
  begin
    digit_sum = 4'd0;
    for (digit = 0; digit < 4; digit = digit + 1) begin
      digit_sum = digit_sum + {2'b00, row[4+2*digit+:2]};
    end
    high_mod3 = (digit_sum >= 4'd12) ? 2'd0 : (digit_sum >= 4'd9) ? digit_sum[1:0] - 2'd1 :
                (digit_sum >= 4'd6) ? digit_sum[1:0] - 2'd2 : (digit_sum >= 4'd3) ? digit_sum[1:0] - 2'd3 :
                digit_sum[1:0];
    if (ROWS == 48) begin
      amv_row_slot = {high_mod3, row[3:0]};
    end else begin
      amv_row_slot = row[5:0] & (ROWS[5:0] - 6'd1);
    end
  end
endfunction
