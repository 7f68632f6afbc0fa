// SECDED codec, paths relative to the repo root.
rtl/ecc/fl_ecc_enc.v
rtl/ecc/fl_ecc_dec.v
rtl/ecc/fl_scrub.v
