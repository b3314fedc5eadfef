-f rtl/common/common.f
-f rtl/duc/dr_duc.f
-f rtl/rx/rx.f
