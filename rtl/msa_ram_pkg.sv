package msa_ram_pkg;

  // arrays up to this size stay in flops
  localparam int unsigned MSA_RAM_FLOP_MAX_BITS = 4096;

  typedef struct packed {
    longint unsigned depth;
    longint unsigned width;
  } msa_ram_shape_t;

  // macros needed to tile a width x depth array
  function automatic longint unsigned msa_ram_tiles(
      input msa_ram_shape_t shape, input longint unsigned width, input longint unsigned depth);
    return ((depth + shape.depth - 1) / shape.depth) * ((width + shape.width - 1) / shape.width);
  endfunction

  // fewest macros, then fewest unused bits
  function automatic bit msa_ram_better(input msa_ram_shape_t candidate, input msa_ram_shape_t best,
                                        input longint unsigned width, input longint unsigned depth);
    longint unsigned candidate_tiles;
    longint unsigned best_tiles;
    candidate_tiles = msa_ram_tiles(candidate, width, depth);
    best_tiles = msa_ram_tiles(best, width, depth);
    if (candidate_tiles != best_tiles) return candidate_tiles < best_tiles;
    return candidate_tiles * candidate.depth * candidate.width < best_tiles * best.depth * best.width;
  endfunction

endpackage
