rtl/hash/ty_hash_rows_pkg.sv
rtl/hash/ty_hash_pkg.sv
rtl/hash/ty_hash_stash.sv
rtl/hash/ty_hash_insert.sv
rtl/hash/ty_hash_walk.sv
rtl/hash/ty_hash_lookup.sv
rtl/hash/ty_hash_pages.sv
rtl/hash/ty_hash_expand.sv
rtl/hash/ty_hash.sv
