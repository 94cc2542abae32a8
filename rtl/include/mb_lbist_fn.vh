// Helper functions shared by the logic self-test units.

// Lowest set bit of a four-bit mask, 3 when the mask is empty.
function automatic [1:0] first_seg;
  input [3:0] mask;
  begin
    casez (mask)
      4'b???1: first_seg = 2'd0;
      4'b??10: first_seg = 2'd1;
      4'b?100: first_seg = 2'd2;
      default: first_seg = 2'd3;
    endcase
  end
endfunction
