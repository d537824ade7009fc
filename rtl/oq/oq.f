rtl/oq/lq_oq_free.v
rtl/oq/lq_oq_port.v
rtl/oq/lq_oq_regs.v
rtl/oq/lq_oq.v
