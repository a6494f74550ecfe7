// Staging reader bad-line groups

// group of the bad-line mask that holds a line, by tile size code
function [4:0] bad_group;
  input [7:0] line;
  input [1:0] code;
  begin
    case (code)
      2'd0: bad_group = line[4:0];
      2'd1: bad_group = line[5:1];
      2'd2: bad_group = line[6:2];
      default: bad_group = line[7:3];
    endcase
  end
endfunction
