// Whether tile TILE is a source under a configuration, included inside a module with P and TILE.
function cfg_source;
  input run;
  input [1:0] code;
  reg [5:0] sources;
  begin
    sources = P[5:0] >> code;
    cfg_source = run && (TILE < sources);
  end
endfunction
