// PTE decode and checks for one first-stage PTE read at a level
module ist_walker_pte
  import ist_pkg::*;
(
    input  logic      [       63:0] i_pte,
    input  logic      [LEVEL_W-1:0] i_level,
    input  logic                    i_pbmte,
    input  logic                    i_adue,
    output logic                    o_fault,
    output logic                    o_accessed,
    output logic                    o_leaf,
    output logic      [  PPN_W-1:0] o_next_ppn,
    output logic      [  PPN_W-1:0] o_leaf_ppn,
    output ist_size_e               o_size,
    output logic                    o_napot,
    output ist_perm_t               o_perm,
    output logic      [        1:0] o_pbmt,
    output logic                    o_glob
);

  // PTE fields
  localparam int PTE_V = 0;
  localparam int PTE_R = 1;
  localparam int PTE_W = 2;
  localparam int PTE_X = 3;
  localparam int PTE_U = 4;
  localparam int PTE_G = 5;
  localparam int PTE_A = 6;
  localparam int PTE_D = 7;
  localparam int PTE_N = 63;

  logic             valid;
  logic             read;
  logic             write;
  logic             exec;
  logic             accessed;
  logic             napot;
  logic [      6:0] reserved;
  logic [      1:0] pbmt;
  logic [PPN_W-1:0] ppn;
  logic             leaf;
  logic             misaligned;
  logic             bad_common;
  logic             bad_pointer;
  logic             bad_leaf;
  logic [PPN_W-1:0] low_mask;

  assign valid = i_pte[PTE_V];
  assign read = i_pte[PTE_R];
  assign write = i_pte[PTE_W];
  assign exec = i_pte[PTE_X];
  assign accessed = i_pte[PTE_A];
  assign napot = i_pte[PTE_N];
  assign reserved = i_pte[60:54];
  assign pbmt = i_pte[62:61];
  assign ppn = i_pte[53:10];
  assign leaf = read || exec;

  // Superpage alignment
  always_comb begin
    case (i_level)
      2'd0: misaligned = 1'b0;
      2'd1: misaligned = ppn[8:0] != '0;
      2'd2: misaligned = ppn[17:0] != '0;
      default: misaligned = ppn[26:0] != '0;
    endcase
  end

  // Fault checks
  assign bad_common = !valid || (!read && write) || (reserved != '0) || (pbmt == 2'd3) || ((pbmt != 2'd0) && !i_pbmte);
  assign bad_pointer = napot || (pbmt != 2'd0) || i_pte[PTE_D] || accessed || i_pte[PTE_U] || (i_level == '0);
  assign bad_leaf = misaligned || (!accessed && !i_adue) || (napot && ((i_level != '0) || (ppn[3:0] != 4'b1000)));

  assign o_fault = bad_common || (leaf ? bad_leaf : bad_pointer);
  assign o_leaf = leaf;
  assign o_accessed = accessed;
  assign o_next_ppn = ppn;

  // Normalised leaf
  assign o_napot = napot;
  assign o_size = napot ? SZ_64K : ist_pkg::ist_size_e'(ist_walker_pkg::ist_level_size(i_level));
  assign low_mask = {{(PPN_W - VPN_W) {1'b1}}, ist_size_mask(o_size)};
  assign o_leaf_ppn = ppn & low_mask;
  assign o_perm = '{r: read, w: write, x: exec, u: i_pte[PTE_U], d: i_pte[PTE_D]};
  assign o_pbmt = pbmt;
  assign o_glob = i_pte[PTE_G];

endmodule
