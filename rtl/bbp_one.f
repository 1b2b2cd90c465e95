-GNUM_BANDS=1
-GNUM_SLICES=1
-GFFT_PATHS=1
-f rtl/bbp_files.f
