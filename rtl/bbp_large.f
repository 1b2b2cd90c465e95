-GNUM_BANDS=3
-GNUM_SLICES=16
-GFFT_PATHS=2
-f rtl/bbp_files.f
