// Tiling of a RAM wrapper's array onto one kind of macro. It is included in the body of each
// wrapper, after WORDS, WIDTH and the macro tables (MacroCount, MacroWords, MacroBits,
// MacroWidth, MacroHeight), so it has no include guard.

localparam int unsigned FlopLimit = 4096;
localparam longint unsigned Halo = 400;

function automatic int unsigned tiles(int unsigned size, int unsigned tile);
  return (size + tile - 1) / tile;
endfunction

// Pick the tiling with the least area, halos included, so that many small macros lose to
// a few large ones.
function automatic int unsigned best_macro();
  int unsigned best;
  longint unsigned best_area;
  longint unsigned area;
  best = 0;
  best_area = '1;
  for (int unsigned index = 0; index < MacroCount; index++) begin
    area = 64'(tiles(WORDS, MacroWords[index])) * 64'(tiles(WIDTH, MacroBits[index])) *
        (MacroWidth[index] + Halo) * (MacroHeight[index] + Halo);
    if (area < best_area) begin
      best = index;
      best_area = area;
    end
  end
  return best;
endfunction

// macro grid
localparam int unsigned Macro = best_macro();
localparam int unsigned MacroDepth = MacroWords[Macro];
localparam int unsigned MacroWordBits = MacroBits[Macro];
localparam int unsigned MacroAddrWidth = unsigned'($clog2(MacroDepth));
localparam int unsigned Rows = tiles(WORDS, MacroDepth);
localparam int unsigned Columns = tiles(WIDTH, MacroWordBits);
localparam int unsigned RowWidth = Rows > 1 ? unsigned'($clog2(Rows)) : 1;
localparam int unsigned PaddedWidth = Columns * MacroWordBits;
localparam int unsigned MuxRows = 1 << RowWidth;
