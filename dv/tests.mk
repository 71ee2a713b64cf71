# cocotb test runs, one call each:
# $(eval $(call cocotb_test,NAME,TOPLEVEL,FILE LISTS,TEST MODULES,PYTHON PATH,PARAMETERS[,SIMULATORS]))
# The macro models are added to every file list. Without SIMULATORS a run
# goes on both simulators.

$(eval $(call cocotb_test,prim_rst_sync,abx_rst_sync,rtl/abx_prim.f,test_abx_rst_sync,dv/unit/prim,))
$(eval $(call cocotb_test,prim_fifo_flops,abx_fifo,rtl/abx_prim.f,test_abx_fifo,dv/unit/prim,-GWidth=8 -GDepth=5))
$(eval $(call cocotb_test,prim_fifo_pair,abx_fifo,rtl/abx_prim.f,test_abx_fifo,dv/unit/prim,-GWidth=9 -GDepth=2))
$(eval $(call cocotb_test,prim_fifo_ram,abx_fifo,rtl/abx_prim.f,test_abx_fifo,dv/unit/prim,-GWidth=100 -GDepth=48))
$(eval $(call cocotb_test,prim_ram_1r1w_flops,abx_ram_1r1w,rtl/abx_prim.f,test_abx_ram_1r1w,dv/unit/prim,-GDepth=24 -GWidth=16))
$(eval $(call cocotb_test,prim_ram_1r1w_macro,abx_ram_1r1w,rtl/abx_prim.f,test_abx_ram_1r1w,dv/unit/prim,-GDepth=200 -GWidth=50))
$(eval $(call cocotb_test,prim_ram_1p_flops,abx_ram_1p,rtl/abx_prim.f,test_abx_ram_1p,dv/unit/prim,-GDepth=24 -GWidth=16))
$(eval $(call cocotb_test,prim_ram_1p_macro,abx_ram_1p,rtl/abx_prim.f,test_abx_ram_1p,dv/unit/prim,-GDepth=300 -GWidth=40))
$(eval $(call cocotb_test,unit_csr_walker,abx_csr_walker,dv/unit/walker/walker.f,test_abx_csr_walker,dv/unit/walker,))
