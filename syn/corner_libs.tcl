# RVT libraries of one process corner (SS or FF)
proc corner_libs {process} {
  set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
  return [list \
            $lib_dir/asap7sc7p5t_AO_RVT_${process}_nldm_211120.lib.gz \
            $lib_dir/asap7sc7p5t_INVBUF_RVT_${process}_nldm_220122.lib.gz \
            $lib_dir/asap7sc7p5t_OA_RVT_${process}_nldm_211120.lib.gz \
            $lib_dir/asap7sc7p5t_SEQ_RVT_${process}_nldm_220123.lib \
            $lib_dir/asap7sc7p5t_SIMPLE_RVT_${process}_nldm_211120.lib.gz]
}
