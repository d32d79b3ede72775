rtl/p2u/dbf_p2u_mul_lo.v
rtl/p2u/dbf_p2u_lane.v
rtl/p2u/dbf_p2u_lanes.v
rtl/p2u/dbf_p2u_setup.v
rtl/p2u/dbf_p2u_reader.v
rtl/p2u/dbf_p2u_writer.v
rtl/p2u/dbf_p2u.v
