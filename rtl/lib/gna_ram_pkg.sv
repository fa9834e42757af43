// Macro shapes of the RAM wrappers

package gna_ram_pkg;

  // Arrays up to this size stay in registers
  localparam int unsigned MaxRegisterBits = 4096;

  // Placement halo around each macro, in nm
  localparam longint unsigned HaloNm = 2000;

  typedef enum int unsigned {
    KIND_SRAM,
    KIND_REGFILE
  } macro_kind_e;

  // Platform macros with their outline in nm. One-port SRAMs first, then the
  // one-read one-write register files.
  localparam int unsigned NumShapes = 12;
  localparam macro_kind_e ShapeKind[NumShapes] = '{
      KIND_SRAM,
      KIND_SRAM,
      KIND_SRAM,
      KIND_SRAM,
      KIND_SRAM,
      KIND_SRAM,
      KIND_SRAM,
      KIND_SRAM,
      KIND_SRAM,
      KIND_REGFILE,
      KIND_REGFILE,
      KIND_REGFILE
  };
  localparam longint unsigned ShapeDepth[NumShapes] = '{
      64, 64, 64, 64, 128, 256, 256, 256, 2048, 32, 64, 128
  };
  localparam longint unsigned ShapeWidth[NumShapes] = '{
      21, 25, 28, 256, 64, 32, 34, 256, 39, 46, 64, 64
  };
  localparam longint unsigned ShapeSizeX[NumShapes] = '{
      5510, 13110, 14630, 33250, 16720, 8360, 8930, 33250, 20330, 6080, 8360, 8360
  };
  localparam longint unsigned ShapeSizeY[NumShapes] = '{
      11200, 6000, 6000, 46800, 21600, 42000, 42000, 84000, 166600, 16800, 28000, 33600
  };

  // Pick the shape of one kind whose tiling takes the least area, halos included
  function automatic int unsigned pick_shape(macro_kind_e kind, longint unsigned depth,
                                             longint unsigned width);
    longint unsigned best_area;
    longint unsigned area;
    int unsigned     best;
    best = 0;
    best_area = '1;
    for (int unsigned i = 0; i < NumShapes; i++) begin
      area = ((depth + ShapeDepth[i] - 1) / ShapeDepth[i]) * ((width + ShapeWidth[i] - 1) / ShapeWidth[i])
          * (ShapeSizeX[i] + 2 * HaloNm) * (ShapeSizeY[i] + 2 * HaloNm);
      if (ShapeKind[i] == kind && area < best_area) begin
        best_area = area;
        best = i;
      end
    end
    return best;
  endfunction

endpackage
