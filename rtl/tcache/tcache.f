slr_tcache_pkg.sv
slr_tcache_foot.sv
slr_tcache_pass.sv
slr_tcache_tag_bank.sv
slr_tcache_tags.sv
slr_tcache_mshr.sv
slr_tcache_queue.sv
slr_tcache_data.sv
slr_tcache_group.sv
slr_tcache_texel.sv
slr_tcache_out.sv
slr_tcache.sv
