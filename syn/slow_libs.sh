# Slow-corner libraries

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
lib_cache=/tmp/bbp_asap7_lib
mkdir -p "$lib_cache"

# Unpack each group once
# The platform ships some groups compressed and some not. Each run unpacks into its own temporary
# file because several runs can start together.
SYNTH_LIBS=""
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  lib=$lib_cache/asap7sc7p5t_$group.lib
  if [ ! -s "$lib" ]; then
    if [ -f "$lib_dir/asap7sc7p5t_$group.lib.gz" ]; then
      zcat "$lib_dir/asap7sc7p5t_$group.lib.gz" >"$lib.$$.tmp"
    else
      cp "$lib_dir/asap7sc7p5t_$group.lib" "$lib.$$.tmp"
    fi
    mv "$lib.$$.tmp" "$lib"
  fi
  SYNTH_LIBS="$SYNTH_LIBS $lib"
done
SYNTH_LIBS=${SYNTH_LIBS# }
SYNTH_MACRO_LIBS="$(ls "$lib_dir"/fake*.lib | tr '\n' ' ')"
export SYNTH_LIBS SYNTH_MACRO_LIBS
