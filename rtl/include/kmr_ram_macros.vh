// included inside the body of each ram wrapper, so it has no include guard

// 2 um placement halo on each side, lef sizes in 10 nm units and footprints in 0.1 um2
localparam HALO = 200;

// single-port macros, fakeram7_64x256 is left out because tiles of fakeram7_64x28 take less area
// for every shape
localparam MACRO_256X256 = 0;
localparam MACRO_2048X39 = 1;
localparam MACRO_256X32 = 2;
localparam MACRO_256X34 = 3;
localparam MACRO_128X64 = 4;
localparam MACRO_64X21 = 5;
localparam MACRO_64X25 = 6;
localparam MACRO_64X28 = 7;

// register-file macros
localparam MACRO_RF_128X64 = 8;
localparam MACRO_RF_64X64 = 9;
// unused in the single-port wrapper, because the tables below reach it through their default arms
/* verilator lint_off UNUSEDPARAM */
localparam MACRO_RF_32X46 = 10;
/* verilator lint_on UNUSEDPARAM */

function integer macro_depth;
  input integer macro;
  begin
    case (macro)
      MACRO_256X256: macro_depth = 256;
      MACRO_2048X39: macro_depth = 2048;
      MACRO_256X32: macro_depth = 256;
      MACRO_256X34: macro_depth = 256;
      MACRO_128X64: macro_depth = 128;
      MACRO_64X21: macro_depth = 64;
      MACRO_64X25: macro_depth = 64;
      MACRO_64X28: macro_depth = 64;
      MACRO_RF_128X64: macro_depth = 128;
      MACRO_RF_64X64: macro_depth = 64;
      default: macro_depth = 32;
    endcase
  end
endfunction

function integer macro_width;
  input integer macro;
  begin
    case (macro)
      MACRO_256X256: macro_width = 256;
      MACRO_2048X39: macro_width = 39;
      MACRO_256X32: macro_width = 32;
      MACRO_256X34: macro_width = 34;
      MACRO_128X64: macro_width = 64;
      MACRO_64X21: macro_width = 21;
      MACRO_64X25: macro_width = 25;
      MACRO_64X28: macro_width = 28;
      MACRO_RF_128X64: macro_width = 64;
      MACRO_RF_64X64: macro_width = 64;
      default: macro_width = 46;
    endcase
  end
endfunction

// lef outline with the halo
function integer macro_footprint;
  input integer macro;
  begin
    case (macro)
      MACRO_256X256: macro_footprint = (3325 + 2 * HALO) * (8400 + 2 * HALO) / 1000;
      MACRO_2048X39: macro_footprint = (2033 + 2 * HALO) * (16660 + 2 * HALO) / 1000;
      MACRO_256X32: macro_footprint = (836 + 2 * HALO) * (4200 + 2 * HALO) / 1000;
      MACRO_256X34: macro_footprint = (893 + 2 * HALO) * (4200 + 2 * HALO) / 1000;
      MACRO_128X64: macro_footprint = (1672 + 2 * HALO) * (2160 + 2 * HALO) / 1000;
      MACRO_64X21: macro_footprint = (551 + 2 * HALO) * (1120 + 2 * HALO) / 1000;
      MACRO_64X25: macro_footprint = (1311 + 2 * HALO) * (600 + 2 * HALO) / 1000;
      MACRO_64X28: macro_footprint = (1463 + 2 * HALO) * (600 + 2 * HALO) / 1000;
      MACRO_RF_128X64: macro_footprint = (836 + 2 * HALO) * (3360 + 2 * HALO) / 1000;
      MACRO_RF_64X64: macro_footprint = (836 + 2 * HALO) * (2800 + 2 * HALO) / 1000;
      default: macro_footprint = (608 + 2 * HALO) * (1680 + 2 * HALO) / 1000;
    endcase
  end
endfunction

// smallest total footprint among macros first to last, the lower number on a tie
function integer best_macro;
  input integer first;
  input integer last;
  input integer depth;
  input integer width;
  integer macro;
  integer cost;
  integer best_cost;
  begin
    best_macro = first;
    best_cost  = 0;
    for (macro = first; macro <= last; macro = macro + 1) begin
      cost = ((depth + macro_depth(macro) - 1) / macro_depth(macro)) *
          ((width + macro_width(macro) - 1) / macro_width(macro)) * macro_footprint(macro);
      if (macro == first || cost < best_cost) begin
        best_cost  = cost;
        best_macro = macro;
      end
    end
  end
endfunction
