// Platform memory macro shapes and the choice of macros behind each RAM wrapper.
package hn_ram_pkg;

  typedef enum logic [3:0] {
    MacroNone,
    Ram64x21,
    Ram64x25,
    Ram64x28,
    Ram64x256,
    Ram128x64,
    Ram256x32,
    Ram256x34,
    Ram256x256,
    Ram2048x39,
    Regfile32x46,
    Regfile64x64
  } hn_macro_e;

  localparam int unsigned NumShapes = 12;  // MacroNone included

  // Arrays of this many bits or fewer stay in flops
  localparam int unsigned FlopMaxBits = 4096;

  // A deeper array is not built whole in flops, even where flops take less area, because
  // its write enables and read mux take about four cells a bit. Two such tables of 2,048
  // words in flops took the enterprise build from 389,217 to 541,135 cells.
  localparam int unsigned FlopMaxWords = 512;

  // Areas are in units of 0.01 um2. A macro counts with its placement halo of 2 um on
  // every side. A flop bit counts with its write enable and its share of the read mux,
  // as synthesis gave it for a 64 x 64 array.
  localparam int unsigned HaloUm100 = 200;
  localparam int unsigned FlopBitArea = 55;

  typedef struct packed {
    hn_macro_e   shape;
    int unsigned banks;    // macro rows stacked for depth
    int unsigned columns;  // macros side by side for width or write lanes
  } hn_ram_plan_t;

  // SHAPES
  // Footprints are from the LEF views. The platform's fakeregfile_128x64 is left out,
  // because 131 of its 210 M4 signal pins lie closer to its own M4 power straps than the
  // 0.072 um that M4 spacing asks, and the router leaves violations at them that it does
  // not clear. Two stacked fakeregfile_64x64 take its place.
  function automatic int unsigned macro_words(hn_macro_e shape);
    unique case (shape)
      Ram64x21, Ram64x25, Ram64x28, Ram64x256, Regfile64x64: return 64;
      Ram128x64: return 128;
      Ram256x32, Ram256x34, Ram256x256: return 256;
      Ram2048x39: return 2048;
      Regfile32x46: return 32;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned macro_width(hn_macro_e shape);
    unique case (shape)
      Ram64x21: return 21;
      Ram64x25: return 25;
      Ram64x28: return 28;
      Ram64x256, Ram256x256: return 256;
      Ram128x64, Regfile64x64: return 64;
      Ram256x32: return 32;
      Ram256x34: return 34;
      Ram2048x39: return 39;
      Regfile32x46: return 46;
      default: return 1;
    endcase
  endfunction

  // Register files have one read and one write port and a bit write mask. The others
  // have one port and no mask.
  function automatic bit macro_two_port(hn_macro_e shape);
    return shape inside {Regfile32x46, Regfile64x64};
  endfunction

  // Width and height in units of 10 nm
  function automatic longint unsigned macro_x(hn_macro_e shape);
    unique case (shape)
      Ram64x21: return 551;
      Ram64x25: return 1311;
      Ram64x28: return 1463;
      Ram64x256, Ram256x256: return 3325;
      Ram128x64: return 1672;
      Ram256x32, Regfile64x64: return 836;
      Ram256x34: return 893;
      Ram2048x39: return 2033;
      Regfile32x46: return 608;
      default: return 0;
    endcase
  endfunction

  function automatic longint unsigned macro_y(hn_macro_e shape);
    unique case (shape)
      Ram64x21: return 1120;
      Ram64x25, Ram64x28: return 600;
      Ram64x256: return 4680;
      Ram128x64: return 2160;
      Ram256x32, Ram256x34: return 4200;
      Ram256x256: return 8400;
      Ram2048x39: return 16660;
      Regfile32x46: return 1680;
      Regfile64x64: return 2800;
      default: return 0;
    endcase
  endfunction

  function automatic longint unsigned macro_area(hn_macro_e shape);
    return (macro_x(shape) + 2 * HaloUm100) * (macro_y(shape) + 2 * HaloUm100) / 100;
  endfunction

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // PLAN
  // Macros side by side, and each write lane in columns of its own, so that a lane is
  // written through the write enables of its columns. The bit mask of a register file
  // is tied high, because synthesis builds no buffer tree to macro pins and one mask
  // register would drive every mask pin of a lane.
  function automatic int unsigned plan_columns(hn_macro_e shape, int unsigned width,
                                               int unsigned lanes);
    return lanes * ceil_div(width / lanes, macro_width(shape));
  endfunction

  // Words held in flops past the last macro row
  function automatic int unsigned plan_flop_words(hn_macro_e shape, int unsigned banks,
                                                  int unsigned words);
    int unsigned in_macros;
    in_macros = banks * macro_words(shape);
    return (words > in_macros) ? words - in_macros : 0;
  endfunction

  // Lowest area of flops, of whole macro rows, or of whole rows with the last partial
  // row in flops. Arrays up to FlopMaxBits always stay in flops, and arrays deeper than
  // FlopMaxWords go to macros where a shape fits.
  function automatic hn_ram_plan_t ram_plan(int unsigned words, int unsigned width,
                                            int unsigned lanes, bit two_port);
    hn_ram_plan_t best;
    hn_ram_plan_t plan;
    longint unsigned best_area;
    longint unsigned area;

    best = '{shape: MacroNone, banks: 0, columns: 0};
    best_area = longint'(words) * width * FlopBitArea;
    if (words * width <= FlopMaxBits) return best;
    if (words > FlopMaxWords) best_area = '1;

    for (int shape = 1; shape < NumShapes; shape++) begin
      plan.shape = hn_macro_e'(shape);
      if (macro_two_port(plan.shape) == two_port) begin
        plan.columns = plan_columns(plan.shape, width, lanes);
        for (int whole = 0; whole < 2; whole++) begin
          plan.banks = (whole != 0) ? ceil_div(words, macro_words(plan.shape)) :
              words / macro_words(plan.shape);
          if (plan.banks != 0) begin
            area = longint'(plan.banks * plan.columns) * macro_area(plan.shape) +
                longint'(plan_flop_words(plan.shape, plan.banks, words)) * width * FlopBitArea;
            if (area < best_area) begin
              best = plan;
              best_area = area;
            end
          end
        end
      end
    end
    return best;
  endfunction

endpackage
