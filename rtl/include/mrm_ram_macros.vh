// RAM wrapper sizing

// Largest array kept in flops, in bits
localparam integer MRM_RAM_FLOP_LIMIT = 4096;

// Leave the constant functions out of coverage, because they run only at
// elaboration
// verilator coverage_off

// Keep small arrays in flops unless the instance asks for macros
function integer mrm_ram_in_flops;
  input integer ram_depth;
  input integer ram_width;
  input integer ram_force_macros;
  begin
    if (ram_force_macros == 0 && ram_depth * ram_width <= MRM_RAM_FLOP_LIMIT) begin
      mrm_ram_in_flops = 1;
    end else begin
      mrm_ram_in_flops = 0;
    end
  end
endfunction

// Macro tables, area in units of 0.01 um^2 with a 2 um halo on every side.
// Two-port arrays use only the fakeregfile macros, because the single-port
// fakeram7 macros cannot read and write in one cycle.
function integer mrm_ram_macro_count;
  input integer ram_two_port;
  begin
    mrm_ram_macro_count = (ram_two_port != 0) ? 3 : 9;
  end
endfunction

function integer mrm_ram_macro_depth;
  input integer ram_two_port;
  input integer ram_macro;
  begin
    if (ram_two_port != 0) begin
      case (ram_macro)
        0: mrm_ram_macro_depth = 128;
        1: mrm_ram_macro_depth = 64;
        default: mrm_ram_macro_depth = 32;
      endcase
    end else begin
      case (ram_macro)
        0: mrm_ram_macro_depth = 64;
        1: mrm_ram_macro_depth = 256;
        2: mrm_ram_macro_depth = 128;
        3: mrm_ram_macro_depth = 256;
        4: mrm_ram_macro_depth = 256;
        5: mrm_ram_macro_depth = 2048;
        6: mrm_ram_macro_depth = 64;
        7: mrm_ram_macro_depth = 64;
        default: mrm_ram_macro_depth = 64;
      endcase
    end
  end
endfunction

function integer mrm_ram_macro_width;
  input integer ram_two_port;
  input integer ram_macro;
  begin
    if (ram_two_port != 0) begin
      case (ram_macro)
        0: mrm_ram_macro_width = 64;
        1: mrm_ram_macro_width = 64;
        default: mrm_ram_macro_width = 46;
      endcase
    end else begin
      case (ram_macro)
        0: mrm_ram_macro_width = 256;
        1: mrm_ram_macro_width = 256;
        2: mrm_ram_macro_width = 64;
        3: mrm_ram_macro_width = 32;
        4: mrm_ram_macro_width = 34;
        5: mrm_ram_macro_width = 39;
        6: mrm_ram_macro_width = 21;
        7: mrm_ram_macro_width = 25;
        default: mrm_ram_macro_width = 28;
      endcase
    end
  end
endfunction

function integer mrm_ram_macro_area;
  input integer ram_two_port;
  input integer ram_macro;
  begin
    if (ram_two_port != 0) begin
      case (ram_macro)
        0: mrm_ram_macro_area = 46624;
        1: mrm_ram_macro_area = 39680;
        default: mrm_ram_macro_area = 21008;
      endcase
    end else begin
      case (ram_macro)
        0: mrm_ram_macro_area = 189484;
        1: mrm_ram_macro_area = 328240;
        2: mrm_ram_macro_area = 53248;
        3: mrm_ram_macro_area = 57040;
        4: mrm_ram_macro_area = 59800;
        5: mrm_ram_macro_area = 416264;
        6: mrm_ram_macro_area = 14592;
        7: mrm_ram_macro_area = 17200;
        default: mrm_ram_macro_area = 18700;
      endcase
    end
  end
endfunction

// Pick the smallest tiled area
function integer mrm_ram_best_macro;
  input integer ram_two_port;
  input integer ram_depth;
  input integer ram_width;
  integer ram_macros;
  integer ram_macro;
  integer ram_rows;
  integer ram_columns;
  integer ram_cost;
  integer ram_best_cost;
  begin
    mrm_ram_best_macro = 0;
    ram_best_cost = 0;
    ram_macros = mrm_ram_macro_count(ram_two_port);
    for (ram_macro = 0; ram_macro < ram_macros; ram_macro = ram_macro + 1) begin
      ram_rows = (ram_depth + mrm_ram_macro_depth(ram_two_port, ram_macro) - 1) /
          mrm_ram_macro_depth(ram_two_port, ram_macro);
      ram_columns = (ram_width + mrm_ram_macro_width(ram_two_port, ram_macro) - 1) /
          mrm_ram_macro_width(ram_two_port, ram_macro);
      ram_cost = ram_rows * ram_columns * mrm_ram_macro_area(ram_two_port, ram_macro);
      if (ram_macro == 0 || ram_cost < ram_best_cost) begin
        mrm_ram_best_macro = ram_macro;
        ram_best_cost = ram_cost;
      end
    end
  end
endfunction

// Entries behind one read register, a macro row or the whole flop array
function integer mrm_ram_row_depth;
  input integer ram_two_port;
  input integer ram_depth;
  input integer ram_width;
  input integer ram_force_macros;
  begin
    if (mrm_ram_in_flops(ram_depth, ram_width, ram_force_macros) != 0) begin
      mrm_ram_row_depth = ram_depth;
    end else begin
      mrm_ram_row_depth =
          mrm_ram_macro_depth(ram_two_port, mrm_ram_best_macro(ram_two_port, ram_depth, ram_width));
    end
  end
endfunction

// verilator coverage_on
