rtl/ingress/mrm_ingress_ts.v
rtl/ingress/mrm_ingress_dc.v
rtl/ingress/mrm_ingress_adc.v
rtl/ingress/mrm_ingress_core.v
rtl/ingress/mrm_ingress_stream.v
rtl/ingress/mrm_ingress.v
