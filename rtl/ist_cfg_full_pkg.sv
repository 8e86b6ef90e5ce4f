// Build configuration: full (two stages, VMIDs, Svadu)
package ist_cfg_pkg;

  localparam bit FULL_BUILD = 1'b1;

  // Default structure sizes
  localparam int NUM_CORES = 8;
  localparam int NUM_SLICES = 8;
  localparam int ITLB_ENTRIES = 32;
  localparam int DTLB_ENTRIES = 48;
  localparam int MISSQ_ENTRIES = 16;
  localparam int GIANT_ENTRIES = 16;
  localparam int SLICE_SETS = 256;
  localparam int NUM_WALKERS = 16;
  localparam int WC_S1_ENTRIES = 32;
  localparam int WC_G_ENTRIES = 32;
  localparam int WC_GPA_ENTRIES = 64;
  localparam int PMP_ENTRIES = 16;
  localparam int IOMMU_QUEUE = 4;

  // Physical memory attributes
  // Addresses outside every region are I/O, and an implicit access there takes an access fault.
  localparam int PMA_REGIONS = 2;
  localparam logic [55:0] PMA_BASE[PMA_REGIONS] = '{56'h00_0000_0000_0000, 56'h00_0080_0000_0000};
  localparam logic [55:0] PMA_LIMIT[PMA_REGIONS] = '{56'h00_0080_0000_0000, 56'h00_00c0_0000_0000};
  localparam bit PMA_ATOMIC[PMA_REGIONS] = '{1'b1, 1'b0};

endpackage
