-GNUM_BANDS=2
-GNUM_SLICES=4
-GFFT_PATHS=1
-f rtl/bbp_files.f
