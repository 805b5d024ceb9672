// Timestamp order by 16-bit parts, included inside a module with TS_W and PART_W.
// The highest differing part decides, so no carry runs over all 64 bits.
function split_below;
  input [TS_W-1:0] a;
  input [TS_W-1:0] b;
  integer part;
  begin
    split_below = 1'b0;
    for (part = 0; part < 4; part = part + 1) begin
      if (a[part*PART_W+:PART_W] != b[part*PART_W+:PART_W]) begin
        split_below = a[part*PART_W+:PART_W] < b[part*PART_W+:PART_W];
      end
    end
  end
endfunction
