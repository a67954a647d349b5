// Verilated -*- C++ -*-
// DESCRIPTION: Verilator output: Design implementation internals
// See Vtb_common.h for the primary calling header

#include "Vtb_common__pch.h"

VlCoroutine Vtb_common___024root___eval_initial__TOP__Vtiming__0(Vtb_common___024root* vlSelf);
VlCoroutine Vtb_common___024root___eval_initial__TOP__Vtiming__1(Vtb_common___024root* vlSelf);
VlCoroutine Vtb_common___024root___eval_initial__TOP__Vtiming__2(Vtb_common___024root* vlSelf);

void Vtb_common___024root___eval_initial(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_initial\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Body
    Vtb_common___024root___eval_initial__TOP__Vtiming__0(vlSelf);
    Vtb_common___024root___eval_initial__TOP__Vtiming__1(vlSelf);
    Vtb_common___024root___eval_initial__TOP__Vtiming__2(vlSelf);
}

void Vtb_common___024root___eval_sample(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_sample\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Body
    vlSelfRef.__Vsampled_TOP__tb_common__DOT__push 
        = vlSelfRef.tb_common__DOT__push;
    vlSelfRef.__Vsampled_TOP__tb_common__DOT__u_fifo__DOT__count_r 
        = vlSelfRef.tb_common__DOT__u_fifo__DOT__count_r;
    vlSelfRef.__Vsampled_TOP__tb_common__DOT__pop = vlSelfRef.tb_common__DOT__pop;
}

#ifdef VL_DEBUG
VL_ATTR_COLD void Vtb_common___024root___dump_triggers__ico(const VlUnpacked<QData/*63:0*/, 1> &triggers, const std::string &tag);
#endif  // VL_DEBUG

bool Vtb_common___024root___eval_ico(Vtb_common___024root* vlSelf, CData/*0:0*/ firstIteration) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_ico\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Body
    vlSelfRef.__VicoTriggered[0U] = ((0xfffffffffffffffeULL 
                                      & vlSelfRef.__VicoTriggered[0U]) 
                                     | (IData)((IData)(firstIteration)));
#ifdef VL_DEBUG
    if (VL_UNLIKELY(vlSymsp->_vm_contextp__->debug())) {
        Vtb_common___024root___dump_triggers__ico(vlSelfRef.__VicoTriggered, "ico"s);
    }
#endif
    return (0U);
}

void Vtb_common___024root___timing_ready(Vtb_common___024root* vlSelf);
void Vtb_common___024root___trigger_orInto__act_vec_vec(VlUnpacked<QData/*63:0*/, 1> &out, const VlUnpacked<QData/*63:0*/, 1> &in);
#ifdef VL_DEBUG
VL_ATTR_COLD void Vtb_common___024root___dump_triggers__act(const VlUnpacked<QData/*63:0*/, 1> &triggers, const std::string &tag);
#endif  // VL_DEBUG
bool Vtb_common___024root___trigger_anySet__act(const VlUnpacked<QData/*63:0*/, 1> &in);
void Vtb_common___024root___timing_resume(Vtb_common___024root* vlSelf);

bool Vtb_common___024root___eval_act(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_act\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Locals
    CData/*0:0*/ __VactExecute;
    // Body
    {
        // Inlined CFunc: _eval_triggers_vec__act
        CData/*0:0*/ __Vinline_0__eval_triggers_vec__act___Vtrigprevexpr_h88bb3435__0;
        __Vinline_0__eval_triggers_vec__act___Vtrigprevexpr_h88bb3435__0 = 0;
        __Vinline_0__eval_triggers_vec__act___Vtrigprevexpr_h88bb3435__0 
            = ((IData)(vlSelfRef.tb_common__DOT__clk) 
               & (IData)(vlSelfRef.tb_common__DOT__u_gate__DOT__enable_latched));
        vlSelfRef.__VactTriggered[0U] = (QData)((IData)(
                                                        ((((~ (IData)(vlSelfRef.tb_common__DOT__clk)) 
                                                           & (IData)(vlSelfRef.__Vtrigprevexpr___TOP__tb_common__DOT__clk__0)) 
                                                          << 4U) 
                                                         | (((vlSelfRef.__VdlySched.awaitingCurrentTime() 
                                                              << 3U) 
                                                             | (((IData)(vlSelfRef.tb_common__DOT__clk) 
                                                                 ^ (IData)(vlSelfRef.__Vtrigprevexpr___TOP__tb_common__DOT__clk__0)) 
                                                                << 2U)) 
                                                            | (((__Vinline_0__eval_triggers_vec__act___Vtrigprevexpr_h88bb3435__0 
                                                                 & (~ (IData)(vlSelfRef.__Vtrigprevexpr_h88bb3435__1))) 
                                                                << 1U) 
                                                               | ((IData)(vlSelfRef.tb_common__DOT__clk) 
                                                                  & (~ (IData)(vlSelfRef.__Vtrigprevexpr___TOP__tb_common__DOT__clk__0))))))));
        vlSelfRef.__Vtrigprevexpr___TOP__tb_common__DOT__clk__0 
            = vlSelfRef.tb_common__DOT__clk;
        vlSelfRef.__Vtrigprevexpr_h88bb3435__1 = __Vinline_0__eval_triggers_vec__act___Vtrigprevexpr_h88bb3435__0;
    }
    Vtb_common___024root___timing_ready(vlSelf);
    Vtb_common___024root___trigger_orInto__act_vec_vec(vlSelfRef.__VactTriggered, vlSelfRef.__VactTriggeredAcc);
#ifdef VL_DEBUG
    if (VL_UNLIKELY(vlSymsp->_vm_contextp__->debug())) {
        Vtb_common___024root___dump_triggers__act(vlSelfRef.__VactTriggered, "act"s);
    }
#endif
    Vtb_common___024root___trigger_orInto__act_vec_vec(vlSelfRef.__VnbaTriggered, vlSelfRef.__VactTriggered);
    __VactExecute = Vtb_common___024root___trigger_anySet__act(vlSelfRef.__VactTriggered);
    if (__VactExecute) {
        vlSelfRef.__VactTriggeredAcc.fill(0ULL);
        Vtb_common___024root___timing_resume(vlSelf);
        {
            // Inlined CFunc: _eval_body__act
            if ((0x0000000000000019ULL & vlSelfRef.__VactTriggered[0U])) {
                {
                    // Inlined CFunc: _act_comb__TOP__0
                    vlSelfRef.tb_common__DOT__u_fifo__DOT__push_ok 
                        = ((4U != (IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__count_r)) 
                           & (IData)(vlSelfRef.tb_common__DOT__push));
                    vlSelfRef.tb_common__DOT__u_fifo__DOT__pop_ok 
                        = ((0U != (IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__count_r)) 
                           & (IData)(vlSelfRef.tb_common__DOT__pop));
                    if ((1U & (~ (IData)(vlSelfRef.tb_common__DOT__clk)))) {
                        vlSelfRef.tb_common__DOT__u_gate__DOT__enable_latched 
                            = (1U & ((~ (IData)(vlSelfRef.tb_common__DOT__rst_n)) 
                                     | (IData)(vlSelfRef.tb_common__DOT__gate_en)));
                    }
                }
            }
        }
    }
    return (__VactExecute);
}

bool Vtb_common___024root___eval_inact(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_inact\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Locals
    CData/*0:0*/ __VinactExecute;
    // Body
    __VinactExecute = vlSelfRef.__VdlySched.awaitingZeroDelay();
    if (__VinactExecute) {
        VL_FATAL_MT("dv/units/selftest/tb_common.sv", 3, "", "ZERODLY: Design Verilated with '--no-sched-zero-delay', but #0 delay executed at runtime");
    }
    return (__VinactExecute);
}

void Vtb_common___024root___nba_sequent__TOP__0(Vtb_common___024root* vlSelf);
void Vtb_common___024root___trigger_clear__act(VlUnpacked<QData/*63:0*/, 1> &out);

bool Vtb_common___024root___eval_nba(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_nba\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Locals
    CData/*0:0*/ __VnbaExecute;
    // Body
    __VnbaExecute = Vtb_common___024root___trigger_anySet__act(vlSelfRef.__VnbaTriggered);
    if (__VnbaExecute) {
        {
            // Inlined CFunc: _eval_body__nba
            if ((1ULL & vlSelfRef.__VnbaTriggered[0U])) {
                Vtb_common___024root___nba_sequent__TOP__0(vlSelf);
            }
            if ((2ULL & vlSelfRef.__VnbaTriggered[0U])) {
                {
                    // Inlined CFunc: _nba_sequent__TOP__1
                    vlSelfRef.tb_common__DOT__gated_copy_r 
                        = ((IData)(vlSelfRef.tb_common__DOT__rst_n)
                            ? (IData)(vlSelfRef.tb_common__DOT__main_count_r)
                            : 0U);
                }
            }
            if ((0x0000000000000019ULL & vlSelfRef.__VnbaTriggered[0U])) {
                {
                    // Inlined CFunc: _nba_comb__TOP__0
                    vlSelfRef.tb_common__DOT__u_fifo__DOT__push_ok 
                        = ((4U != (IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__count_r)) 
                           & (IData)(vlSelfRef.tb_common__DOT__push));
                    vlSelfRef.tb_common__DOT__u_fifo__DOT__pop_ok 
                        = ((0U != (IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__count_r)) 
                           & (IData)(vlSelfRef.tb_common__DOT__pop));
                }
            }
            if ((1ULL & vlSelfRef.__VnbaTriggered[0U])) {
                {
                    // Inlined CFunc: _nba_sequent__TOP__2
                    vlSelfRef.tb_common__DOT__main_count_r 
                        = vlSelfRef.__Vdly__tb_common__DOT__main_count_r;
                }
            }
            if ((0x000000000000000cULL & vlSelfRef.__VnbaTriggered[0U])) {
                {
                    // Inlined CFunc: _nba_sequent__TOP__3
                    if (vlSelfRef.__VdlySet__tb_common__DOT__rst_n__v0) {
                        vlSelfRef.__VdlySet__tb_common__DOT__rst_n__v0 = 0U;
                        vlSelfRef.tb_common__DOT__rst_n = 1U;
                    }
                }
            }
            if ((0x000000000000001dULL & vlSelfRef.__VnbaTriggered[0U])) {
                {
                    // Inlined CFunc: _nba_comb__TOP__1
                    if ((1U & (~ (IData)(vlSelfRef.tb_common__DOT__clk)))) {
                        vlSelfRef.tb_common__DOT__u_gate__DOT__enable_latched 
                            = (1U & ((~ (IData)(vlSelfRef.tb_common__DOT__rst_n)) 
                                     | (IData)(vlSelfRef.tb_common__DOT__gate_en)));
                    }
                }
            }
        }
        Vtb_common___024root___trigger_clear__act(vlSelfRef.__VnbaTriggered);
    }
    return (__VnbaExecute);
}

bool Vtb_common___024root___eval_obs(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_obs\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Body
    return (0U);
}

bool Vtb_common___024root___eval_react(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_react\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Body
    return (0U);
}

void Vtb_common___024root___eval_postponed(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_postponed\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
}

void Vtb_common___024root____VbeforeTrig_hc0e52d82__0(Vtb_common___024root* vlSelf, const char* __VeventDescription);
void Vtb_common___024root____VbeforeTrig_hc0e52d41__0(Vtb_common___024root* vlSelf, const char* __VeventDescription);

VlCoroutine Vtb_common___024root___eval_initial__TOP__Vtiming__0(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_initial__TOP__Vtiming__0\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Locals
    IData/*31:0*/ tb_common__DOT__unnamedblk1__DOT__unnamedblk1_1__DOT____Vrepeat0;
    tb_common__DOT__unnamedblk1__DOT__unnamedblk1_1__DOT____Vrepeat0 = 0;
    IData/*31:0*/ tb_common__DOT__unnamedblk1__DOT__unnamedblk2__DOT__n;
    tb_common__DOT__unnamedblk1__DOT__unnamedblk2__DOT__n = 0;
    IData/*31:0*/ tb_common__DOT__unnamedblk1__DOT__unnamedblk3__DOT__a;
    tb_common__DOT__unnamedblk1__DOT__unnamedblk3__DOT__a = 0;
    IData/*31:0*/ tb_common__DOT__unnamedblk1__DOT__unnamedblk4__DOT__n;
    tb_common__DOT__unnamedblk1__DOT__unnamedblk4__DOT__n = 0;
    IData/*31:0*/ tb_common__DOT__unnamedblk1__DOT__unnamedblk5__DOT__n;
    tb_common__DOT__unnamedblk1__DOT__unnamedblk5__DOT__n = 0;
    // Body
    vlSelfRef.tb_common__DOT__push = 0U;
    vlSelfRef.tb_common__DOT__pop = 0U;
    vlSelfRef.tb_common__DOT__wdata = 0U;
    vlSelfRef.tb_common__DOT__ram_ce = 0U;
    vlSelfRef.tb_common__DOT__ram_we = 0U;
    vlSelfRef.tb_common__DOT__ram_addr = 0U;
    vlSelfRef.tb_common__DOT__ram_wdata = 0U;
    vlSelfRef.tb_common__DOT__gate_en = 0U;
    tb_common__DOT__unnamedblk1__DOT__unnamedblk1_1__DOT____Vrepeat0 = 3U;
    while (VL_LTS_III(32, 0U, tb_common__DOT__unnamedblk1__DOT__unnamedblk1_1__DOT____Vrepeat0)) {
        Vtb_common___024root____VbeforeTrig_hc0e52d82__0(vlSelf, 
                                                         "@(posedge tb_common.clk)");
        co_await vlSelfRef.__VtrigSched_hc0e52d82__0.trigger(0U, 
                                                             nullptr, 
                                                             "@(posedge tb_common.clk)", 
                                                             "dv/units/selftest/tb_common.sv", 
                                                             85);
        tb_common__DOT__unnamedblk1__DOT__unnamedblk1_1__DOT____Vrepeat0 
            = (tb_common__DOT__unnamedblk1__DOT__unnamedblk1_1__DOT____Vrepeat0 
               - (IData)(1U));
    }
    vlSelfRef.__VdlySet__tb_common__DOT__rst_n__v0 = 1U;
    Vtb_common___024root____VbeforeTrig_hc0e52d82__0(vlSelf, 
                                                     "@(posedge tb_common.clk)");
    co_await vlSelfRef.__VtrigSched_hc0e52d82__0.trigger(0U, 
                                                         nullptr, 
                                                         "@(posedge tb_common.clk)", 
                                                         "dv/units/selftest/tb_common.sv", 
                                                         87);
    tb_common__DOT__unnamedblk1__DOT__unnamedblk2__DOT__n = 0U;
    while (VL_GTS_III(32, 0x000007d0U, tb_common__DOT__unnamedblk1__DOT__unnamedblk2__DOT__n)) {
        Vtb_common___024root____VbeforeTrig_hc0e52d41__0(vlSelf, 
                                                         "@(negedge tb_common.clk)");
        co_await vlSelfRef.__VtrigSched_hc0e52d41__0.trigger(0U, 
                                                             nullptr, 
                                                             "@(negedge tb_common.clk)", 
                                                             "dv/units/selftest/tb_common.sv", 
                                                             91);
        vlSelfRef.tb_common__DOT____VlemLogAnd_1 = 
            (4U != (IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__count_r));
        if (vlSelfRef.tb_common__DOT____VlemLogAnd_1) {
            vlSelfRef.tb_common__DOT____VlemExpr_0 
                = VL_URANDOM_RANGE_I(0U, 1U);
            vlSelfRef.tb_common__DOT____VlemLogAnd_1 
                = (1U == vlSelfRef.tb_common__DOT____VlemExpr_0);
        }
        vlSelfRef.tb_common__DOT__push = vlSelfRef.tb_common__DOT____VlemLogAnd_1;
        vlSelfRef.tb_common__DOT____VlemLogAnd_3 = 
            (0U != (IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__count_r));
        if (vlSelfRef.tb_common__DOT____VlemLogAnd_3) {
            vlSelfRef.tb_common__DOT____VlemExpr_2 
                = VL_URANDOM_RANGE_I(0U, 1U);
            vlSelfRef.tb_common__DOT____VlemLogAnd_3 
                = (1U == vlSelfRef.tb_common__DOT____VlemExpr_2);
        }
        vlSelfRef.tb_common__DOT__pop = vlSelfRef.tb_common__DOT____VlemLogAnd_3;
        vlSelfRef.tb_common__DOT__wdata = (0x000000ffU 
                                           & VL_RANDOM_I());
        if (vlSelfRef.tb_common__DOT__pop) {
            if (VL_UNLIKELY((((0U == vlSelfRef.tb_common__DOT__model.size()) 
                              | (vlSelfRef.tb_common__DOT__u_fifo__DOT__store_r
                                 [vlSelfRef.tb_common__DOT__u_fifo__DOT__rd_ptr_r] 
                                 != vlSelfRef.tb_common__DOT__model.at(0U)))))) {
                VL_WRITEF_NX("[%0t] %%Error: tb_common.sv:97: Assertion failed in %m: fifo: read %0h expected %0h\n",5, 'M',vlSymsp->name(),"tb_common.unnamedblk1.unnamedblk2", 'T',-12
                             , '#',64,VL_TIME_UNITED_Q(1)
                             , '#',8,vlSelfRef.tb_common__DOT__u_fifo__DOT__store_r
                             [vlSelfRef.tb_common__DOT__u_fifo__DOT__rd_ptr_r]
                             , '#',32,((0U != vlSelfRef.tb_common__DOT__model.size())
                                        ? vlSelfRef.tb_common__DOT__model.at(0U)
                                        : 0U));
                VL_STOP_MT("dv/units/selftest/tb_common.sv", 97, "");
                vlSelfRef.tb_common__DOT__errors = 
                    ((IData)(1U) + vlSelfRef.tb_common__DOT__errors);
            }
        }
        if (VL_UNLIKELY((((IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__count_r) 
                          != vlSelfRef.tb_common__DOT__model.size())))) {
            VL_WRITEF_NX("[%0t] %%Error: tb_common.sv:102: Assertion failed in %m: fifo: count %0d expected %0d\n",5, 'M',vlSymsp->name(),"tb_common.unnamedblk1.unnamedblk2", 'T',-12
                         , '#',64,VL_TIME_UNITED_Q(1)
                         , '#',3,(IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__count_r)
                         , '~',32,vlSelfRef.tb_common__DOT__model.size());
            VL_STOP_MT("dv/units/selftest/tb_common.sv", 102, "");
            vlSelfRef.tb_common__DOT__errors = ((IData)(1U) 
                                                + vlSelfRef.tb_common__DOT__errors);
        }
        Vtb_common___024root____VbeforeTrig_hc0e52d82__0(vlSelf, 
                                                         "@(posedge tb_common.clk)");
        co_await vlSelfRef.__VtrigSched_hc0e52d82__0.trigger(0U, 
                                                             nullptr, 
                                                             "@(posedge tb_common.clk)", 
                                                             "dv/units/selftest/tb_common.sv", 
                                                             105);
        if (vlSelfRef.tb_common__DOT__pop) {
            std::ignore = vlSelfRef.tb_common__DOT__model.pop_front();
        }
        if (vlSelfRef.tb_common__DOT__push) {
            vlSelfRef.tb_common__DOT__model.push_back(vlSelfRef.tb_common__DOT__wdata);
        }
        tb_common__DOT__unnamedblk1__DOT__unnamedblk2__DOT__n 
            = ((IData)(1U) + tb_common__DOT__unnamedblk1__DOT__unnamedblk2__DOT__n);
    }
    Vtb_common___024root____VbeforeTrig_hc0e52d41__0(vlSelf, 
                                                     "@(negedge tb_common.clk)");
    co_await vlSelfRef.__VtrigSched_hc0e52d41__0.trigger(0U, 
                                                         nullptr, 
                                                         "@(negedge tb_common.clk)", 
                                                         "dv/units/selftest/tb_common.sv", 
                                                         109);
    vlSelfRef.tb_common__DOT__push = 0U;
    vlSelfRef.tb_common__DOT__pop = 0U;
    tb_common__DOT__unnamedblk1__DOT__unnamedblk3__DOT__a = 0U;
    while (VL_GTS_III(32, 0x00000100U, tb_common__DOT__unnamedblk1__DOT__unnamedblk3__DOT__a)) {
        Vtb_common___024root____VbeforeTrig_hc0e52d41__0(vlSelf, 
                                                         "@(negedge tb_common.clk)");
        co_await vlSelfRef.__VtrigSched_hc0e52d41__0.trigger(0U, 
                                                             nullptr, 
                                                             "@(negedge tb_common.clk)", 
                                                             "dv/units/selftest/tb_common.sv", 
                                                             115);
        vlSelfRef.tb_common__DOT__ram_ce = 1U;
        vlSelfRef.tb_common__DOT__ram_we = 1U;
        vlSelfRef.tb_common__DOT__ram_addr = (0x000000ffU 
                                              & tb_common__DOT__unnamedblk1__DOT__unnamedblk3__DOT__a);
        vlSelfRef.tb_common__DOT__ram_wdata = VL_RANDOM_I();
        vlSelfRef.tb_common__DOT__unnamedblk1__DOT__shadow[(0x000000ffU 
                                                            & tb_common__DOT__unnamedblk1__DOT__unnamedblk3__DOT__a)] 
            = vlSelfRef.tb_common__DOT__ram_wdata;
        tb_common__DOT__unnamedblk1__DOT__unnamedblk3__DOT__a 
            = ((IData)(1U) + tb_common__DOT__unnamedblk1__DOT__unnamedblk3__DOT__a);
    }
    tb_common__DOT__unnamedblk1__DOT__unnamedblk4__DOT__n = 0U;
    while (VL_GTS_III(32, 0x000003e8U, tb_common__DOT__unnamedblk1__DOT__unnamedblk4__DOT__n)) {
        Vtb_common___024root____VbeforeTrig_hc0e52d41__0(vlSelf, 
                                                         "@(negedge tb_common.clk)");
        co_await vlSelfRef.__VtrigSched_hc0e52d41__0.trigger(0U, 
                                                             nullptr, 
                                                             "@(negedge tb_common.clk)", 
                                                             "dv/units/selftest/tb_common.sv", 
                                                             123);
        vlSelfRef.tb_common__DOT__ram_ce = 1U;
        vlSelfRef.tb_common__DOT____VlemExpr_4 = VL_URANDOM_RANGE_I(0U, 3U);
        vlSelfRef.tb_common__DOT__ram_we = (0U == vlSelfRef.tb_common__DOT____VlemExpr_4);
        vlSelfRef.tb_common__DOT__ram_addr = (0x000000ffU 
                                              & VL_RANDOM_I());
        vlSelfRef.tb_common__DOT__ram_wdata = VL_RANDOM_I();
        Vtb_common___024root____VbeforeTrig_hc0e52d82__0(vlSelf, 
                                                         "@(posedge tb_common.clk)");
        co_await vlSelfRef.__VtrigSched_hc0e52d82__0.trigger(0U, 
                                                             nullptr, 
                                                             "@(posedge tb_common.clk)", 
                                                             "dv/units/selftest/tb_common.sv", 
                                                             128);
        if (vlSelfRef.tb_common__DOT__ram_we) {
            vlSelfRef.tb_common__DOT__unnamedblk1__DOT__shadow[vlSelfRef.tb_common__DOT__ram_addr] 
                = vlSelfRef.tb_common__DOT__ram_wdata;
        } else {
            Vtb_common___024root____VbeforeTrig_hc0e52d41__0(vlSelf, 
                                                             "@(negedge tb_common.clk)");
            co_await vlSelfRef.__VtrigSched_hc0e52d41__0.trigger(0U, 
                                                                 nullptr, 
                                                                 "@(negedge tb_common.clk)", 
                                                                 "dv/units/selftest/tb_common.sv", 
                                                                 131);
            if (VL_UNLIKELY(((vlSelfRef.tb_common__DOT__ram_rdata 
                              != vlSelfRef.tb_common__DOT__unnamedblk1__DOT__shadow
                              [vlSelfRef.tb_common__DOT__ram_addr])))) {
                VL_WRITEF_NX("[%0t] %%Error: tb_common.sv:133: Assertion failed in %m: ram: addr %0d read %0h expected %0h\n",6, 'M',vlSymsp->name(),"tb_common.unnamedblk1.unnamedblk4", 'T',-12
                             , '#',64,VL_TIME_UNITED_Q(1)
                             , '#',8,(IData)(vlSelfRef.tb_common__DOT__ram_addr)
                             , '#',32,vlSelfRef.tb_common__DOT__ram_rdata
                             , '#',32,vlSelfRef.tb_common__DOT__unnamedblk1__DOT__shadow
                             [vlSelfRef.tb_common__DOT__ram_addr]);
                VL_STOP_MT("dv/units/selftest/tb_common.sv", 133, "");
                vlSelfRef.tb_common__DOT__errors = 
                    ((IData)(1U) + vlSelfRef.tb_common__DOT__errors);
            }
            vlSelfRef.tb_common__DOT__ram_ce = 0U;
        }
        tb_common__DOT__unnamedblk1__DOT__unnamedblk4__DOT__n 
            = ((IData)(1U) + tb_common__DOT__unnamedblk1__DOT__unnamedblk4__DOT__n);
    }
    Vtb_common___024root____VbeforeTrig_hc0e52d41__0(vlSelf, 
                                                     "@(negedge tb_common.clk)");
    co_await vlSelfRef.__VtrigSched_hc0e52d41__0.trigger(0U, 
                                                         nullptr, 
                                                         "@(negedge tb_common.clk)", 
                                                         "dv/units/selftest/tb_common.sv", 
                                                         139);
    vlSelfRef.tb_common__DOT__ram_ce = 0U;
    tb_common__DOT__unnamedblk1__DOT__unnamedblk5__DOT__n = 0U;
    while (VL_GTS_III(32, 0x000000c8U, tb_common__DOT__unnamedblk1__DOT__unnamedblk5__DOT__n)) {
        Vtb_common___024root____VbeforeTrig_hc0e52d41__0(vlSelf, 
                                                         "@(negedge tb_common.clk)");
        co_await vlSelfRef.__VtrigSched_hc0e52d41__0.trigger(0U, 
                                                             nullptr, 
                                                             "@(negedge tb_common.clk)", 
                                                             "dv/units/selftest/tb_common.sv", 
                                                             144);
        vlSelfRef.tb_common__DOT____VlemExpr_5 = VL_URANDOM_RANGE_I(0U, 1U);
        vlSelfRef.tb_common__DOT__gate_en = (1U == vlSelfRef.tb_common__DOT____VlemExpr_5);
        vlSelfRef.tb_common__DOT__unnamedblk1__DOT__held 
            = vlSelfRef.tb_common__DOT__gated_copy_r;
        vlSelfRef.tb_common__DOT__unnamedblk1__DOT__unnamedblk5__DOT__unnamedblk6__DOT__main_before 
            = vlSelfRef.tb_common__DOT__main_count_r;
        vlSelfRef.tb_common__DOT__unnamedblk1__DOT__unnamedblk5__DOT__unnamedblk6__DOT__enabled 
            = vlSelfRef.tb_common__DOT__gate_en;
        Vtb_common___024root____VbeforeTrig_hc0e52d82__0(vlSelf, 
                                                         "@(posedge tb_common.clk)");
        co_await vlSelfRef.__VtrigSched_hc0e52d82__0.trigger(0U, 
                                                             nullptr, 
                                                             "@(posedge tb_common.clk)", 
                                                             "dv/units/selftest/tb_common.sv", 
                                                             152);
        co_await vlSelfRef.__VdlySched.delay(1ULL, 
                                             nullptr, 
                                             "dv/units/selftest/tb_common.sv", 
                                             153);
        if (VL_UNLIKELY((((IData)(vlSelfRef.tb_common__DOT__unnamedblk1__DOT__unnamedblk5__DOT__unnamedblk6__DOT__enabled) 
                          & ((IData)(vlSelfRef.tb_common__DOT__gated_copy_r) 
                             != (IData)(vlSelfRef.tb_common__DOT__unnamedblk1__DOT__unnamedblk5__DOT__unnamedblk6__DOT__main_before)))))) {
            VL_WRITEF_NX("[%0t] %%Error: tb_common.sv:155: Assertion failed in %m: gate: copy %0d expected pre-edge %0d\n",5, 'M',vlSymsp->name(),"tb_common.unnamedblk1.unnamedblk5.unnamedblk6", 'T',-12
                         , '#',64,VL_TIME_UNITED_Q(1)
                         , '#',8,(IData)(vlSelfRef.tb_common__DOT__gated_copy_r)
                         , '#',8,vlSelfRef.tb_common__DOT__unnamedblk1__DOT__unnamedblk5__DOT__unnamedblk6__DOT__main_before);
            VL_STOP_MT("dv/units/selftest/tb_common.sv", 155, "");
            vlSelfRef.tb_common__DOT__errors = ((IData)(1U) 
                                                + vlSelfRef.tb_common__DOT__errors);
        }
        if (VL_UNLIKELY((((~ (IData)(vlSelfRef.tb_common__DOT__unnamedblk1__DOT__unnamedblk5__DOT__unnamedblk6__DOT__enabled)) 
                          & ((IData)(vlSelfRef.tb_common__DOT__gated_copy_r) 
                             != (IData)(vlSelfRef.tb_common__DOT__unnamedblk1__DOT__held)))))) {
            VL_WRITEF_NX("[%0t] %%Error: tb_common.sv:159: Assertion failed in %m: gate: copy changed while gated\n",3, 'M',vlSymsp->name(),"tb_common.unnamedblk1.unnamedblk5.unnamedblk6", 'T',-12
                         , '#',64,VL_TIME_UNITED_Q(1));
            VL_STOP_MT("dv/units/selftest/tb_common.sv", 159, "");
            vlSelfRef.tb_common__DOT__errors = ((IData)(1U) 
                                                + vlSelfRef.tb_common__DOT__errors);
        }
        tb_common__DOT__unnamedblk1__DOT__unnamedblk5__DOT__n 
            = ((IData)(1U) + tb_common__DOT__unnamedblk1__DOT__unnamedblk5__DOT__n);
    }
    if (VL_LIKELY(((0U == vlSelfRef.tb_common__DOT__errors)))) {
        VL_WRITEF_NX("TEST PASSED\n",0);
    } else {
        VL_WRITEF_NX("[%0t] %%Fatal: tb_common.sv:166: Assertion failed in %m: tb_common: %0d errors\n",4, 'M',vlSymsp->name(),"tb_common.unnamedblk1", 'T',-12
                     , '#',64,VL_TIME_UNITED_Q(1), '~',32,vlSelfRef.tb_common__DOT__errors);
        VL_STOP_MT("dv/units/selftest/tb_common.sv", 166, "", false);
    }
    VL_FINISH_MT("dv/units/selftest/tb_common.sv", 167, "");
    co_return;
}

VlCoroutine Vtb_common___024root___eval_initial__TOP__Vtiming__1(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_initial__TOP__Vtiming__1\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Locals
    IData/*31:0*/ tb_common__DOT__unnamedblk1_2__DOT____Vrepeat1;
    tb_common__DOT__unnamedblk1_2__DOT____Vrepeat1 = 0;
    // Body
    tb_common__DOT__unnamedblk1_2__DOT____Vrepeat1 = 0x000186a0U;
    while (VL_LTS_III(32, 0U, tb_common__DOT__unnamedblk1_2__DOT____Vrepeat1)) {
        Vtb_common___024root____VbeforeTrig_hc0e52d82__0(vlSelf, 
                                                         "@(posedge tb_common.clk)");
        co_await vlSelfRef.__VtrigSched_hc0e52d82__0.trigger(0U, 
                                                             nullptr, 
                                                             "@(posedge tb_common.clk)", 
                                                             "dv/units/selftest/tb_common.sv", 
                                                             171);
        tb_common__DOT__unnamedblk1_2__DOT____Vrepeat1 
            = (tb_common__DOT__unnamedblk1_2__DOT____Vrepeat1 
               - (IData)(1U));
    }
    VL_WRITEF_NX("[%0t] %%Fatal: tb_common.sv:172: Assertion failed in %m: tb_common: cycle watchdog\n",3, 'M',vlSymsp->name(),"tb_common", 'T',-12
                 , '#',64,VL_TIME_UNITED_Q(1));
    VL_STOP_MT("dv/units/selftest/tb_common.sv", 172, "", false);
    co_return;
}

VlCoroutine Vtb_common___024root___eval_initial__TOP__Vtiming__2(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_initial__TOP__Vtiming__2\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Body
    while (VL_LIKELY(!vlSymsp->_vm_contextp__->gotFinish())) {
        co_await vlSelfRef.__VdlySched.delay(5ULL, 
                                             nullptr, 
                                             "dv/units/selftest/tb_common.sv", 
                                             10);
        vlSelfRef.tb_common__DOT__clk = (1U & (~ (IData)(vlSelfRef.tb_common__DOT__clk)));
    }
    co_return;
}

bool Vtb_common___024root___trigger_anySet__ico(const VlUnpacked<QData/*63:0*/, 1> &in) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___trigger_anySet__ico\n"); );
    // Locals
    IData/*31:0*/ n;
    // Body
    n = 0U;
    do {
        if (in[n]) {
            return (1U);
        }
        n = ((IData)(1U) + n);
    } while ((1U > n));
    return (0U);
}

bool Vtb_common___024root___trigger_anySet__act(const VlUnpacked<QData/*63:0*/, 1> &in) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___trigger_anySet__act\n"); );
    // Locals
    IData/*31:0*/ n;
    // Body
    n = 0U;
    do {
        if (in[n]) {
            return (1U);
        }
        n = ((IData)(1U) + n);
    } while ((1U > n));
    return (0U);
}

void Vtb_common___024root___nba_sequent__TOP__0(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___nba_sequent__TOP__0\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Locals
    IData/*31:0*/ __VdlyVal__tb_common__DOT__u_ram__DOT__g_behav__DOT__mem__v0;
    __VdlyVal__tb_common__DOT__u_ram__DOT__g_behav__DOT__mem__v0 = 0;
    CData/*7:0*/ __VdlyDim0__tb_common__DOT__u_ram__DOT__g_behav__DOT__mem__v0;
    __VdlyDim0__tb_common__DOT__u_ram__DOT__g_behav__DOT__mem__v0 = 0;
    CData/*0:0*/ __VdlySet__tb_common__DOT__u_ram__DOT__g_behav__DOT__mem__v0;
    __VdlySet__tb_common__DOT__u_ram__DOT__g_behav__DOT__mem__v0 = 0;
    CData/*7:0*/ __VdlyVal__tb_common__DOT__u_fifo__DOT__store_r__v0;
    __VdlyVal__tb_common__DOT__u_fifo__DOT__store_r__v0 = 0;
    CData/*1:0*/ __VdlyDim0__tb_common__DOT__u_fifo__DOT__store_r__v0;
    __VdlyDim0__tb_common__DOT__u_fifo__DOT__store_r__v0 = 0;
    CData/*0:0*/ __VdlySet__tb_common__DOT__u_fifo__DOT__store_r__v0;
    __VdlySet__tb_common__DOT__u_fifo__DOT__store_r__v0 = 0;
    // Body
    if (vlSymsp->_vm_contextp__->assertCtlGet(VerilatedAssertCtlQuery::ASSERT_CTL_ON, 1, 1)) {
        if (vlSymsp->_vm_contextp__->assertCtlGet(VerilatedAssertCtlQuery::ASSERT_CTL_FAIL_ON, 1, 1)) {
            if (vlSelfRef.tb_common__DOT__rst_n) {
                if (VL_UNLIKELY(((4U < (IData)(vlSelfRef.__Vsampled_TOP__tb_common__DOT__u_fifo__DOT__count_r))))) {
                    VL_WRITEF_NX("[%0t] %%Error: lh_fifo.sv:72: Assertion failed in %m: 'assert' failed.\n",3, 'M',vlSymsp->name(),"tb_common.u_fifo.a_count_bound", 'T',-12
                                 , '#',64,VL_TIME_UNITED_Q(1));
                    VL_STOP_MT("rtl/lh_fifo.sv", 72, "");
                }
                if (VL_UNLIKELY(((1U & (~ ((~ (IData)(vlSelfRef.__Vsampled_TOP__tb_common__DOT__push)) 
                                           | (4U != (IData)(vlSelfRef.__Vsampled_TOP__tb_common__DOT__u_fifo__DOT__count_r)))))))) {
                    VL_WRITEF_NX("[%0t] %%Error: lh_fifo.sv:65: Assertion failed in %m: lh_fifo: push while full\n",3, 'M',vlSymsp->name(),"tb_common.u_fifo.a_no_overflow", 'T',-12
                                 , '#',64,VL_TIME_UNITED_Q(1));
                    VL_STOP_MT("rtl/lh_fifo.sv", 65, "");
                }
                if (VL_UNLIKELY(((1U & (~ ((~ (IData)(vlSelfRef.__Vsampled_TOP__tb_common__DOT__pop)) 
                                           | (0U != (IData)(vlSelfRef.__Vsampled_TOP__tb_common__DOT__u_fifo__DOT__count_r)))))))) {
                    VL_WRITEF_NX("[%0t] %%Error: lh_fifo.sv:69: Assertion failed in %m: lh_fifo: pop while empty\n",3, 'M',vlSymsp->name(),"tb_common.u_fifo.a_no_underflow", 'T',-12
                                 , '#',64,VL_TIME_UNITED_Q(1));
                    VL_STOP_MT("rtl/lh_fifo.sv", 69, "");
                }
            }
        }
    }
    vlSelfRef.__Vdly__tb_common__DOT__main_count_r 
        = vlSelfRef.tb_common__DOT__main_count_r;
    __VdlySet__tb_common__DOT__u_ram__DOT__g_behav__DOT__mem__v0 = 0U;
    __VdlySet__tb_common__DOT__u_fifo__DOT__store_r__v0 = 0U;
    if (vlSelfRef.tb_common__DOT__ram_ce) {
        if (vlSelfRef.tb_common__DOT__ram_we) {
            __VdlyVal__tb_common__DOT__u_ram__DOT__g_behav__DOT__mem__v0 
                = vlSelfRef.tb_common__DOT__ram_wdata;
            __VdlyDim0__tb_common__DOT__u_ram__DOT__g_behav__DOT__mem__v0 
                = vlSelfRef.tb_common__DOT__ram_addr;
            __VdlySet__tb_common__DOT__u_ram__DOT__g_behav__DOT__mem__v0 = 1U;
        }
        if ((1U & (~ (IData)(vlSelfRef.tb_common__DOT__ram_we)))) {
            vlSelfRef.tb_common__DOT__ram_rdata = vlSelfRef.tb_common__DOT__u_ram__DOT__g_behav__DOT__mem
                [vlSelfRef.tb_common__DOT__ram_addr];
        }
    }
    if (vlSelfRef.tb_common__DOT__u_fifo__DOT__push_ok) {
        __VdlyVal__tb_common__DOT__u_fifo__DOT__store_r__v0 
            = vlSelfRef.tb_common__DOT__wdata;
        __VdlyDim0__tb_common__DOT__u_fifo__DOT__store_r__v0 
            = vlSelfRef.tb_common__DOT__u_fifo__DOT__wr_ptr_r;
        __VdlySet__tb_common__DOT__u_fifo__DOT__store_r__v0 = 1U;
    }
    if (vlSelfRef.tb_common__DOT__rst_n) {
        vlSelfRef.__Vdly__tb_common__DOT__main_count_r 
            = (0x000000ffU & ((IData)(1U) + (IData)(vlSelfRef.tb_common__DOT__main_count_r)));
        vlSelfRef.tb_common__DOT__u_fifo__DOT__rd_ptr_r 
            = (3U & ((IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__pop_ok)
                      ? (((IData)(1U) + (IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__rd_ptr_r)) 
                         & (- (IData)((3U != (IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__rd_ptr_r)))))
                      : (IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__rd_ptr_r)));
        vlSelfRef.tb_common__DOT__u_fifo__DOT__wr_ptr_r 
            = (3U & ((IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__push_ok)
                      ? (((IData)(1U) + (IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__wr_ptr_r)) 
                         & (- (IData)((3U != (IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__wr_ptr_r)))))
                      : (IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__wr_ptr_r)));
        vlSelfRef.tb_common__DOT__u_fifo__DOT__count_r 
            = (7U & (((IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__count_r) 
                      + (IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__push_ok)) 
                     - (IData)(vlSelfRef.tb_common__DOT__u_fifo__DOT__pop_ok)));
    } else {
        vlSelfRef.__Vdly__tb_common__DOT__main_count_r = 0U;
        vlSelfRef.tb_common__DOT__u_fifo__DOT__rd_ptr_r = 0U;
        vlSelfRef.tb_common__DOT__u_fifo__DOT__wr_ptr_r = 0U;
        vlSelfRef.tb_common__DOT__u_fifo__DOT__count_r = 0U;
    }
    if (__VdlySet__tb_common__DOT__u_fifo__DOT__store_r__v0) {
        vlSelfRef.tb_common__DOT__u_fifo__DOT__store_r[__VdlyDim0__tb_common__DOT__u_fifo__DOT__store_r__v0] 
            = __VdlyVal__tb_common__DOT__u_fifo__DOT__store_r__v0;
    }
    if (__VdlySet__tb_common__DOT__u_ram__DOT__g_behav__DOT__mem__v0) {
        vlSelfRef.tb_common__DOT__u_ram__DOT__g_behav__DOT__mem[__VdlyDim0__tb_common__DOT__u_ram__DOT__g_behav__DOT__mem__v0] 
            = __VdlyVal__tb_common__DOT__u_ram__DOT__g_behav__DOT__mem__v0;
    }
}

void Vtb_common___024root___timing_ready(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___timing_ready\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Body
    if ((1ULL & vlSelfRef.__VactTriggered[0U])) {
        vlSelfRef.__VtrigSched_hc0e52d82__0.ready("@(posedge tb_common.clk)");
    }
    if ((0x0000000000000010ULL & vlSelfRef.__VactTriggered[0U])) {
        vlSelfRef.__VtrigSched_hc0e52d41__0.ready("@(negedge tb_common.clk)");
    }
}

void Vtb_common___024root___timing_resume(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___timing_resume\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Body
    vlSelfRef.__VtrigSched_hc0e52d82__0.moveToResumeQueue(
                                                          "@(posedge tb_common.clk)");
    vlSelfRef.__VtrigSched_hc0e52d41__0.moveToResumeQueue(
                                                          "@(negedge tb_common.clk)");
    vlSelfRef.__VtrigSched_hc0e52d82__0.resume("@(posedge tb_common.clk)");
    vlSelfRef.__VtrigSched_hc0e52d41__0.resume("@(negedge tb_common.clk)");
    if ((8ULL & vlSelfRef.__VactTriggered[0U])) {
        vlSelfRef.__VdlySched.resume();
    }
}

void Vtb_common___024root___trigger_orInto__act_vec_vec(VlUnpacked<QData/*63:0*/, 1> &out, const VlUnpacked<QData/*63:0*/, 1> &in) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___trigger_orInto__act_vec_vec\n"); );
    // Locals
    IData/*31:0*/ n;
    // Body
    n = 0U;
    do {
        out[n] = (out[n] | in[n]);
        n = ((IData)(1U) + n);
    } while ((0U >= n));
}

void Vtb_common___024root___trigger_clear__act(VlUnpacked<QData/*63:0*/, 1> &out) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___trigger_clear__act\n"); );
    // Locals
    IData/*31:0*/ n;
    // Body
    n = 0U;
    do {
        out[n] = 0ULL;
        n = ((IData)(1U) + n);
    } while ((1U > n));
}

void Vtb_common___024root____VbeforeTrig_hc0e52d82__0(Vtb_common___024root* vlSelf, const char* __VeventDescription) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root____VbeforeTrig_hc0e52d82__0\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Locals
    VlUnpacked<QData/*63:0*/, 1> __VTmp;
    // Body
    __VTmp[0U] = (QData)((IData)(((((~ (IData)(vlSelfRef.tb_common__DOT__clk)) 
                                    & (IData)(vlSelfRef.__Vtrigprevexpr___TOP__tb_common__DOT__clk__0)) 
                                   << 4U) | ((IData)(vlSelfRef.tb_common__DOT__clk) 
                                             & (~ (IData)(vlSelfRef.__Vtrigprevexpr___TOP__tb_common__DOT__clk__0))))));
    vlSelfRef.__Vtrigprevexpr___TOP__tb_common__DOT__clk__0 
        = vlSelfRef.tb_common__DOT__clk;
    if ((1ULL & __VTmp[0U])) {
        vlSelfRef.__VtrigSched_hc0e52d82__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d82__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d82__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d82__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d82__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d82__0.ready(__VeventDescription);
    }
    if ((0x0000000000000010ULL & __VTmp[0U])) {
        vlSelfRef.__VtrigSched_hc0e52d41__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d41__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d41__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d41__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d41__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d41__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d41__0.ready(__VeventDescription);
    }
    vlSelfRef.__VactTriggeredAcc[0U] = (vlSelfRef.__VactTriggeredAcc[0U] 
                                        | __VTmp[0U]);
}

void Vtb_common___024root____VbeforeTrig_hc0e52d41__0(Vtb_common___024root* vlSelf, const char* __VeventDescription) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root____VbeforeTrig_hc0e52d41__0\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Locals
    VlUnpacked<QData/*63:0*/, 1> __VTmp;
    // Body
    __VTmp[0U] = (QData)((IData)(((((~ (IData)(vlSelfRef.tb_common__DOT__clk)) 
                                    & (IData)(vlSelfRef.__Vtrigprevexpr___TOP__tb_common__DOT__clk__0)) 
                                   << 4U) | ((IData)(vlSelfRef.tb_common__DOT__clk) 
                                             & (~ (IData)(vlSelfRef.__Vtrigprevexpr___TOP__tb_common__DOT__clk__0))))));
    vlSelfRef.__Vtrigprevexpr___TOP__tb_common__DOT__clk__0 
        = vlSelfRef.tb_common__DOT__clk;
    if ((1ULL & __VTmp[0U])) {
        vlSelfRef.__VtrigSched_hc0e52d82__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d82__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d82__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d82__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d82__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d82__0.ready(__VeventDescription);
    }
    if ((0x0000000000000010ULL & __VTmp[0U])) {
        vlSelfRef.__VtrigSched_hc0e52d41__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d41__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d41__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d41__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d41__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d41__0.ready(__VeventDescription);
        vlSelfRef.__VtrigSched_hc0e52d41__0.ready(__VeventDescription);
    }
    vlSelfRef.__VactTriggeredAcc[0U] = (vlSelfRef.__VactTriggeredAcc[0U] 
                                        | __VTmp[0U]);
}

#ifdef VL_DEBUG
void Vtb_common___024root___eval_debug_assertions(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_debug_assertions\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
}
#endif  // VL_DEBUG
