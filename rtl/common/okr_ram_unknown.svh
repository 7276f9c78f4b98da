// UNKNOWN READ DATA
// Without X, --x-assign unique makes each 'x one constant for the whole run, which a consumer
// of stale data can pass with, so Verilator draws a new random word instead.
localparam int unsigned RandWords = (Width + 31) / 32;

function automatic logic [Width-1:0] unknown_word();
`ifdef VERILATOR
  logic [Width-1:0] word;
  word = '0;
  for (int i = 0; i < RandWords; i++) begin
    word = (word << 32) | Width'($urandom);
  end
  return word;
`else
  return 'x;
`endif
endfunction
