syn/pnr/regfile_block/regfile_block_ring.v
syn/pnr/regfile_block/regfile_block.v
