rtl/aut/dbf_aut_lane.v
rtl/aut/dbf_aut.v
