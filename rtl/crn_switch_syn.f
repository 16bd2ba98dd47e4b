+define+CRN_RAM_MACRO
-f rtl/crn_switch.f
