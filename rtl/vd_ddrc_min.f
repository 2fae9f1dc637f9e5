+define+VD_BUILD_MIN
-F vd_ddrc.f
