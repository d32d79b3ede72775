rtl/ewu/dbf_ewu_lane.v
rtl/ewu/dbf_ewu_lanes.v
rtl/ewu/dbf_ewu_reader.v
rtl/ewu/dbf_ewu_decode.v
rtl/ewu/dbf_ewu_writer.v
rtl/ewu/dbf_ewu.v
