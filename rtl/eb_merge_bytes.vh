// Byte-strobe merge of a register write, included inside the modules that use it

function [31:0] merge_bytes;
  input [31:0] old_value;
  input [31:0] data;
  input [3:0] strb;
  integer b;
  begin
    merge_bytes = old_value;
    for (b = 0; b < 4; b = b + 1) begin
      if (strb[b]) merge_bytes[b*8+:8] = data[b*8+:8];
    end
  end
endfunction
