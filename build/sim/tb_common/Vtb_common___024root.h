// Verilated -*- C++ -*-
// DESCRIPTION: Verilator output: Design internal header
// See Vtb_common.h for the primary calling header

#ifndef VERILATED_VTB_COMMON___024ROOT_H_
#define VERILATED_VTB_COMMON___024ROOT_H_  // guard

#include "verilated.h"
#include "verilated_timing.h"


class Vtb_common__Syms;

class alignas(VL_CACHE_LINE_BYTES) Vtb_common___024root final {
  public:

    // DESIGN SPECIFIC STATE
    CData/*0:0*/ tb_common__DOT____VlemLogAnd_3;
    CData/*0:0*/ tb_common__DOT____VlemLogAnd_1;
    CData/*0:0*/ tb_common__DOT__clk;
    CData/*0:0*/ tb_common__DOT__rst_n;
    CData/*0:0*/ tb_common__DOT__push;
    CData/*0:0*/ tb_common__DOT__pop;
    CData/*7:0*/ tb_common__DOT__wdata;
    CData/*0:0*/ tb_common__DOT__ram_ce;
    CData/*0:0*/ tb_common__DOT__ram_we;
    CData/*7:0*/ tb_common__DOT__ram_addr;
    CData/*0:0*/ tb_common__DOT__gate_en;
    CData/*7:0*/ tb_common__DOT__main_count_r;
    CData/*7:0*/ tb_common__DOT__gated_copy_r;
    CData/*7:0*/ tb_common__DOT__unnamedblk1__DOT__held;
    CData/*7:0*/ tb_common__DOT__unnamedblk1__DOT__unnamedblk5__DOT__unnamedblk6__DOT__main_before;
    CData/*0:0*/ tb_common__DOT__unnamedblk1__DOT__unnamedblk5__DOT__unnamedblk6__DOT__enabled;
    CData/*0:0*/ tb_common__DOT__u_gate__DOT__enable_latched;
    CData/*1:0*/ tb_common__DOT__u_fifo__DOT__wr_ptr_r;
    CData/*1:0*/ tb_common__DOT__u_fifo__DOT__rd_ptr_r;
    CData/*2:0*/ tb_common__DOT__u_fifo__DOT__count_r;
    CData/*0:0*/ tb_common__DOT__u_fifo__DOT__push_ok;
    CData/*0:0*/ tb_common__DOT__u_fifo__DOT__pop_ok;
    CData/*7:0*/ __Vdly__tb_common__DOT__main_count_r;
    CData/*0:0*/ __VdlySet__tb_common__DOT__rst_n__v0;
    CData/*0:0*/ __Vsampled_TOP__tb_common__DOT__push;
    CData/*2:0*/ __Vsampled_TOP__tb_common__DOT__u_fifo__DOT__count_r;
    CData/*0:0*/ __Vsampled_TOP__tb_common__DOT__pop;
    CData/*0:0*/ __Vtrigprevexpr___TOP__tb_common__DOT__clk__0;
    CData/*0:0*/ __Vtrigprevexpr_h88bb3435__1;
    IData/*31:0*/ tb_common__DOT____VlemExpr_5;
    IData/*31:0*/ tb_common__DOT____VlemExpr_4;
    IData/*31:0*/ tb_common__DOT____VlemExpr_2;
    IData/*31:0*/ tb_common__DOT____VlemExpr_0;
    IData/*31:0*/ tb_common__DOT__errors;
    IData/*31:0*/ tb_common__DOT__ram_wdata;
    IData/*31:0*/ tb_common__DOT__ram_rdata;
    IData/*31:0*/ __Vi;
    VlUnpacked<IData/*31:0*/, 256> tb_common__DOT__unnamedblk1__DOT__shadow;
    VlUnpacked<IData/*31:0*/, 256> tb_common__DOT__u_ram__DOT__g_behav__DOT__mem;
    VlUnpacked<CData/*7:0*/, 4> tb_common__DOT__u_fifo__DOT__store_r;
    VlUnpacked<QData/*63:0*/, 1> __VstlTriggered;
    VlUnpacked<QData/*63:0*/, 1> __VicoTriggered;
    VlUnpacked<QData/*63:0*/, 1> __VactTriggered;
    VlUnpacked<QData/*63:0*/, 1> __VactTriggeredAcc;
    VlUnpacked<QData/*63:0*/, 1> __VnbaTriggered;
    VlQueue<CData/*7:0*/> tb_common__DOT__model;
    VlDelayScheduler __VdlySched;
    VlTriggerScheduler __VtrigSched_hc0e52d82__0;
    VlTriggerScheduler __VtrigSched_hc0e52d41__0;

    // INTERNAL VARIABLES
    Vtb_common__Syms* vlSymsp;
    const char* vlNamep;

    // CONSTRUCTORS
    Vtb_common___024root(Vtb_common__Syms* symsp, const char* namep);
    ~Vtb_common___024root();
    VL_UNCOPYABLE(Vtb_common___024root);

    // INTERNAL METHODS
    void __Vconfigure(bool first);
};


#endif  // guard
