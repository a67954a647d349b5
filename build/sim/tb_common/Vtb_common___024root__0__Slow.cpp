// Verilated -*- C++ -*-
// DESCRIPTION: Verilator output: Design implementation internals
// See Vtb_common.h for the primary calling header

#include "Vtb_common__pch.h"

void Vtb_common___024root___timing_ready(Vtb_common___024root* vlSelf);

VL_ATTR_COLD void Vtb_common___024root___eval_static(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_static\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Body
    {
        // Inlined CFunc: _eval_static__TOP
        vlSelfRef.tb_common__DOT__clk = 0U;
        vlSelfRef.tb_common__DOT__rst_n = 0U;
        vlSelfRef.tb_common__DOT__errors = 0U;
        const uint64_t __VscopeHash = VL_MURMUR64_HASH(vlSelf->vlNamep);
        for (int __Vi0 = 0; __Vi0 < 256; ++__Vi0) {
            vlSelfRef.tb_common__DOT__unnamedblk1__DOT__shadow[__Vi0] = VL_SCOPED_RAND_RESET_I(32, __VscopeHash, 1827661558123055048ull);
        }
        vlSelfRef.tb_common__DOT__unnamedblk1__DOT__held = VL_SCOPED_RAND_RESET_I(8, __VscopeHash, 13703235673235768155ull);
        vlSelfRef.tb_common__DOT__unnamedblk1__DOT__unnamedblk5__DOT__unnamedblk6__DOT__main_before = VL_SCOPED_RAND_RESET_I(8, __VscopeHash, 9062213761746596244ull);
        vlSelfRef.tb_common__DOT__unnamedblk1__DOT__unnamedblk5__DOT__unnamedblk6__DOT__enabled = VL_SCOPED_RAND_RESET_I(1, __VscopeHash, 3245264566000954392ull);
    }
    vlSelfRef.__Vtrigprevexpr___TOP__tb_common__DOT__clk__0 = 0U;
    vlSelfRef.__Vtrigprevexpr_h88bb3435__1 = 0U;
    Vtb_common___024root___timing_ready(vlSelf);
    do {
        vlSelfRef.__VactTriggeredAcc[vlSelfRef.__Vi] 
            = vlSelfRef.__VactTriggered[vlSelfRef.__Vi];
        vlSelfRef.__Vi = ((IData)(1U) + vlSelfRef.__Vi);
    } while ((0U >= vlSelfRef.__Vi));
}

#ifdef VL_DEBUG
VL_ATTR_COLD void Vtb_common___024root___dump_triggers__stl(const VlUnpacked<QData/*63:0*/, 1> &triggers, const std::string &tag);
#endif  // VL_DEBUG
VL_ATTR_COLD bool Vtb_common___024root___trigger_anySet__stl(const VlUnpacked<QData/*63:0*/, 1> &in);

VL_ATTR_COLD bool Vtb_common___024root___eval_stl(Vtb_common___024root* vlSelf, CData/*0:0*/ firstIteration) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_stl\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Locals
    CData/*0:0*/ __VstlExecute;
    // Body
    vlSelfRef.__VstlTriggered[0U] = ((0xfffffffffffffffeULL 
                                      & vlSelfRef.__VstlTriggered[0U]) 
                                     | (IData)((IData)(firstIteration)));
#ifdef VL_DEBUG
    if (VL_UNLIKELY(vlSymsp->_vm_contextp__->debug())) {
        Vtb_common___024root___dump_triggers__stl(vlSelfRef.__VstlTriggered, "stl"s);
    }
#endif
    __VstlExecute = Vtb_common___024root___trigger_anySet__stl(vlSelfRef.__VstlTriggered);
    if (__VstlExecute) {
        {
            // Inlined CFunc: _eval_body__stl
            if ((1ULL & vlSelfRef.__VstlTriggered[0U])) {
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
    return (__VstlExecute);
}

VL_ATTR_COLD void Vtb_common___024root___eval_dump_triggers__stl(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_dump_triggers__stl\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Body
#ifdef VL_DEBUG
    Vtb_common___024root___dump_triggers__stl(vlSelfRef.__VstlTriggered, "stl"s);
#endif
}

#ifdef VL_DEBUG
VL_ATTR_COLD void Vtb_common___024root___dump_triggers__ico(const VlUnpacked<QData/*63:0*/, 1> &triggers, const std::string &tag);
#endif  // VL_DEBUG

VL_ATTR_COLD void Vtb_common___024root___eval_dump_triggers__ico(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_dump_triggers__ico\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Body
#ifdef VL_DEBUG
    Vtb_common___024root___dump_triggers__ico(vlSelfRef.__VicoTriggered, "ico"s);
#endif
}

#ifdef VL_DEBUG
VL_ATTR_COLD void Vtb_common___024root___dump_triggers__act(const VlUnpacked<QData/*63:0*/, 1> &triggers, const std::string &tag);
#endif  // VL_DEBUG

VL_ATTR_COLD void Vtb_common___024root___eval_dump_triggers__act(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_dump_triggers__act\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Body
#ifdef VL_DEBUG
    Vtb_common___024root___dump_triggers__act(vlSelfRef.__VactTriggered, "act"s);
#endif
}

VL_ATTR_COLD void Vtb_common___024root___eval_dump_triggers__nba(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_dump_triggers__nba\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Body
#ifdef VL_DEBUG
    Vtb_common___024root___dump_triggers__act(vlSelfRef.__VnbaTriggered, "nba"s);
#endif
}

VL_ATTR_COLD void Vtb_common___024root___eval_dump_triggers__obs(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_dump_triggers__obs\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
}

VL_ATTR_COLD void Vtb_common___024root___eval_dump_triggers__react(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_dump_triggers__react\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
}

VL_ATTR_COLD void Vtb_common___024root___eval_final(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___eval_final\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
}

#ifdef VL_DEBUG
VL_ATTR_COLD void Vtb_common___024root___dump_triggers__stl(const VlUnpacked<QData/*63:0*/, 1> &triggers, const std::string &tag) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___dump_triggers__stl\n"); );
    // Body
    if ((1U & (~ (IData)(Vtb_common___024root___trigger_anySet__stl(triggers))))) {
        VL_DBG_MSGS("         No '" + tag + "' region triggers active\n");
    }
    if ((1U & (IData)(triggers[0U]))) {
        VL_DBG_MSGS("         '" + tag + "' region trigger index 0 is active: Internal 'stl' trigger - first iteration\n");
    }
}
#endif  // VL_DEBUG

VL_ATTR_COLD bool Vtb_common___024root___trigger_anySet__stl(const VlUnpacked<QData/*63:0*/, 1> &in) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___trigger_anySet__stl\n"); );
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

bool Vtb_common___024root___trigger_anySet__ico(const VlUnpacked<QData/*63:0*/, 1> &in);

#ifdef VL_DEBUG
VL_ATTR_COLD void Vtb_common___024root___dump_triggers__ico(const VlUnpacked<QData/*63:0*/, 1> &triggers, const std::string &tag) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___dump_triggers__ico\n"); );
    // Body
    if ((1U & (~ (IData)(Vtb_common___024root___trigger_anySet__ico(triggers))))) {
        VL_DBG_MSGS("         No '" + tag + "' region triggers active\n");
    }
    if ((1U & (IData)(triggers[0U]))) {
        VL_DBG_MSGS("         '" + tag + "' region trigger index 0 is active: Internal 'ico' trigger - first iteration\n");
    }
}
#endif  // VL_DEBUG

bool Vtb_common___024root___trigger_anySet__act(const VlUnpacked<QData/*63:0*/, 1> &in);

#ifdef VL_DEBUG
VL_ATTR_COLD void Vtb_common___024root___dump_triggers__act(const VlUnpacked<QData/*63:0*/, 1> &triggers, const std::string &tag) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___dump_triggers__act\n"); );
    // Body
    if ((1U & (~ (IData)(Vtb_common___024root___trigger_anySet__act(triggers))))) {
        VL_DBG_MSGS("         No '" + tag + "' region triggers active\n");
    }
    if ((1U & (IData)(triggers[0U]))) {
        VL_DBG_MSGS("         '" + tag + "' region trigger index 0 is active: @(posedge tb_common.clk)\n");
    }
    if ((1U & (IData)((triggers[0U] >> 1U)))) {
        VL_DBG_MSGS("         '" + tag + "' region trigger index 1 is active: @(posedge (tb_common.clk & tb_common.u_gate.enable_latched))\n");
    }
    if ((1U & (IData)((triggers[0U] >> 2U)))) {
        VL_DBG_MSGS("         '" + tag + "' region trigger index 2 is active: @(edge tb_common.clk)\n");
    }
    if ((1U & (IData)((triggers[0U] >> 3U)))) {
        VL_DBG_MSGS("         '" + tag + "' region trigger index 3 is active: @([true] __VdlySched.awaitingCurrentTime())\n");
    }
    if ((1U & (IData)((triggers[0U] >> 4U)))) {
        VL_DBG_MSGS("         '" + tag + "' region trigger index 4 is active: @(negedge tb_common.clk)\n");
    }
}
#endif  // VL_DEBUG

VL_ATTR_COLD void Vtb_common___024root___ctor_var_reset(Vtb_common___024root* vlSelf) {
    VL_DEBUG_IF(VL_DBG_MSGF("+    Vtb_common___024root___ctor_var_reset\n"); );
    Vtb_common__Syms* const __restrict vlSymsp VL_ATTR_UNUSED = vlSelf->vlSymsp;
    auto& vlSelfRef = std::ref(*vlSelf).get();
    // Body
    const uint64_t __VscopeHash = VL_MURMUR64_HASH(vlSelf->vlNamep);
    vlSelf->tb_common__DOT__push = VL_SCOPED_RAND_RESET_I(1, __VscopeHash, 10195879383862896269ull);
    vlSelf->tb_common__DOT__pop = VL_SCOPED_RAND_RESET_I(1, __VscopeHash, 3037226705363838751ull);
    vlSelf->tb_common__DOT__wdata = VL_SCOPED_RAND_RESET_I(8, __VscopeHash, 9451953160911387701ull);
    vlSelf->tb_common__DOT__model.atDefault() = 0;
    vlSelf->tb_common__DOT__ram_ce = VL_SCOPED_RAND_RESET_I(1, __VscopeHash, 3338501911571227254ull);
    vlSelf->tb_common__DOT__ram_we = VL_SCOPED_RAND_RESET_I(1, __VscopeHash, 5497542009279427460ull);
    vlSelf->tb_common__DOT__ram_addr = VL_SCOPED_RAND_RESET_I(8, __VscopeHash, 10349400247065558072ull);
    vlSelf->tb_common__DOT__ram_wdata = VL_SCOPED_RAND_RESET_I(32, __VscopeHash, 12527236245352610054ull);
    vlSelf->tb_common__DOT__ram_rdata = VL_SCOPED_RAND_RESET_I(32, __VscopeHash, 15826642639694306871ull);
    vlSelf->tb_common__DOT__gate_en = VL_SCOPED_RAND_RESET_I(1, __VscopeHash, 15580241740994806424ull);
    vlSelf->tb_common__DOT__main_count_r = VL_SCOPED_RAND_RESET_I(8, __VscopeHash, 14382911906261073860ull);
    vlSelf->tb_common__DOT__gated_copy_r = VL_SCOPED_RAND_RESET_I(8, __VscopeHash, 227738107575211803ull);
    vlSelf->tb_common__DOT__u_gate__DOT__enable_latched = VL_SCOPED_RAND_RESET_I(1, __VscopeHash, 14001457818830093220ull);
    for (int __Vi0 = 0; __Vi0 < 256; ++__Vi0) {
        vlSelf->tb_common__DOT__u_ram__DOT__g_behav__DOT__mem[__Vi0] = VL_SCOPED_RAND_RESET_I(32, __VscopeHash, 4222488010151922714ull);
    }
    for (int __Vi0 = 0; __Vi0 < 4; ++__Vi0) {
        vlSelf->tb_common__DOT__u_fifo__DOT__store_r[__Vi0] = VL_SCOPED_RAND_RESET_I(8, __VscopeHash, 15124805445341400362ull);
    }
    vlSelf->tb_common__DOT__u_fifo__DOT__wr_ptr_r = VL_SCOPED_RAND_RESET_I(2, __VscopeHash, 14383986264548351751ull);
    vlSelf->tb_common__DOT__u_fifo__DOT__rd_ptr_r = VL_SCOPED_RAND_RESET_I(2, __VscopeHash, 18024845060425662192ull);
    vlSelf->tb_common__DOT__u_fifo__DOT__count_r = VL_SCOPED_RAND_RESET_I(3, __VscopeHash, 4436524767972821409ull);
    vlSelf->tb_common__DOT__u_fifo__DOT__push_ok = VL_SCOPED_RAND_RESET_I(1, __VscopeHash, 6345127056863804191ull);
    vlSelf->tb_common__DOT__u_fifo__DOT__pop_ok = VL_SCOPED_RAND_RESET_I(1, __VscopeHash, 4396221704338539362ull);
    vlSelf->__Vdly__tb_common__DOT__main_count_r = 0;
    vlSelf->__VdlySet__tb_common__DOT__rst_n__v0 = 0;
    vlSelf->__Vsampled_TOP__tb_common__DOT__push = 0;
    vlSelf->__Vsampled_TOP__tb_common__DOT__u_fifo__DOT__count_r = 0;
    vlSelf->__Vsampled_TOP__tb_common__DOT__pop = 0;
    for (int __Vi0 = 0; __Vi0 < 1; ++__Vi0) {
        vlSelf->__VstlTriggered[__Vi0] = 0;
    }
    for (int __Vi0 = 0; __Vi0 < 1; ++__Vi0) {
        vlSelf->__VicoTriggered[__Vi0] = 0;
    }
    for (int __Vi0 = 0; __Vi0 < 1; ++__Vi0) {
        vlSelf->__VactTriggered[__Vi0] = 0;
    }
    for (int __Vi0 = 0; __Vi0 < 1; ++__Vi0) {
        vlSelf->__VactTriggeredAcc[__Vi0] = 0;
    }
    vlSelf->__Vtrigprevexpr___TOP__tb_common__DOT__clk__0 = 0;
    vlSelf->__Vtrigprevexpr_h88bb3435__1 = 0;
    for (int __Vi0 = 0; __Vi0 < 1; ++__Vi0) {
        vlSelf->__VnbaTriggered[__Vi0] = 0;
    }
    vlSelf->__Vi = 0;
}
