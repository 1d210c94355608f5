`verilator_config
// ============================================================================
// tile_block.vlt  Tile built once as a hierarchical block
// ============================================================================

// Every hw_tile instance of a build shares one model
hier_block -module "hw_tile"

// Wrapper of the block that Verilator writes into the build folder
coverage_off -file "*/Vhw_tile_*"
