+define+QDC_ASAP7
-f rtl/qdc_ddrc.f
rtl/asap7/fakeregfile_64x64.sv
