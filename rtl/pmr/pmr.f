rtl/pmr/dbf_pmr_axil.v
rtl/pmr/dbf_pmr_power.v
rtl/pmr/dbf_pmr_irq.v
rtl/pmr/dbf_pmr_gate.v
rtl/pmr/dbf_pmr.v
