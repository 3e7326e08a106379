+define+HNT_MACROS
-F macros/hnt_macros.f
-F hnt_dll_top.f
