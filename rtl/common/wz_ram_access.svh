// =============================================================================
// wz_ram_access.svh : Testbench access to a behavioral RAM array
// =============================================================================

// Included in the behavioral model of a RAM wrapper, which declares mem, DEPTH and WIDTH

// Testbench access by hierarchical call
function automatic void inject_error(input int unsigned addr, input logic [WIDTH-1:0] flip_mask);
  if (addr < DEPTH) begin
    mem[addr] = mem[addr] ^ flip_mask;
  end else begin
    $error("%m: inject_error address %0d outside %0d words", addr, DEPTH);
  end
endfunction

function automatic logic [WIDTH-1:0] peek(input int unsigned addr);
  if (addr >= DEPTH) begin
    $error("%m: peek address %0d outside %0d words", addr, DEPTH);
  end
  return mem[addr];
endfunction

function automatic void poke(input int unsigned addr, input logic [WIDTH-1:0] value);
  if (addr < DEPTH) begin
    mem[addr] = value;
  end else begin
    $error("%m: poke address %0d outside %0d words", addr, DEPTH);
  end
endfunction
