# CLOCK
set clk_name clk
set clk_period 1876
create_clock -name $clk_name -period $clk_period [get_ports clk]

# PORT BUDGETS
# The mesh station, the AXI interconnect and the APB bridge launch from and
# capture into flops on the same clock. Each side of a port gets 30% of the
# period (560 ps), which covers a neighbour's clock-to-output at the slow
# corner (about 90 ps) and the route between the blocks, and leaves 1,316 ps
# for the slice's first or last stage.
#
# The earliest input arrives 35 ps after the edge, a neighbour flop's
# clock-to-output at the fast corner with no logic after it. The minimum
# output delay of -10 ps stands for the hold time of a neighbour's capture
# flop at the fast corner (under 7 ps), with no credit taken for the route.
set input_max 560
set input_min 35
set output_max 560
set output_min -10

set data_inputs [all_inputs -no_clocks]

# BEGIN GENERATED BUDGETS
# Written by syn/port_budget.py from the synthesized port timing of every
# unit with 100 ps of route between units. Regenerate, do not edit.
set unit_port_budgets {
  sfl_axi_master {
    {output 1035 axi_mshr_accept_tag {5}}
    {output 1045 axi_mshr_accept_tag {4}}
    {output 1055 axi_mshr_accept_tag {2-3}}
    {output 1065 axi_mshr_accept_tag {0-1}}
    {output 1000 axi_mshr_accept_valid {}}
    {output 810 axi_mshr_read_req_ready {}}
    {output 810 axi_mshr_read_rsp {9-121 123-203 212-214 217-218 220-222 224-225 227-230 232-233 235-236 239-254 264-265 269-274 276-280 282-283 285-288 290-291 293-294 297-298 300-301 305 310-311 314-320 323-326 329-330 332-343 347-348 352-354 356-357 360-362 365 370-371 374-375 377-381 384-390 392-394 399-400 403-407 412 415-417 419-422 424-427 430-435 438-440 443-445 448 451-454 456 459-473 476-477 484 486-488 491-493 496 501-504 507-517}}
    {output 815 axi_mshr_read_rsp {1-8 204-211 215-216 219 223 226 231 234 237-238 255-263 266-268 275 281 284 289 292 295-296 299 302-304 306-309 312-313 321-322 327-328 331 344-346 349-351 355 358-359 363-364 366-369 372-373 382-383 391 395-398 401-402 410-411 413-414 428-429 436-437 441-442 446-447 449-450 455 457-458 474-475 478-483 489-490 497-500 506 518-519}}
    {output 820 axi_mshr_read_rsp {376 408-409 418 423 485 494-495 505}}
    {output 840 axi_mshr_read_rsp {122 520}}
    {output 850 axi_mshr_read_rsp {0}}
    {output 1320 axi_mshr_read_rsp {526}}
    {output 1360 axi_mshr_read_rsp {525}}
    {output 1370 axi_mshr_read_rsp {523}}
    {output 1385 axi_mshr_read_rsp {521}}
    {output 1390 axi_mshr_read_rsp {524}}
    {output 1395 axi_mshr_read_rsp {522}}
    {output 1390 axi_mshr_read_rsp_valid {}}
    {output 900 axi_read_err_event {44-83}}
    {output 920 axi_read_err_event {86}}
    {output 930 axi_read_err_event {43 84}}
    {output 940 axi_read_err_event {8-9}}
    {output 945 axi_read_err_event {16-21}}
    {output 1020 axi_read_err_event {0-4 6-7 10-15 22-42 85 87-89}}
    {output 1025 axi_read_err_event {5}}
    {output 795 axi_wbb_write_req_ready {}}
    {output 1025 axi_wbb_write_rsp {0}}
    {output 1220 axi_wbb_write_rsp {2 4}}
    {output 1225 axi_wbb_write_rsp {3}}
    {output 1230 axi_wbb_write_rsp {5}}
    {output 1235 axi_wbb_write_rsp {6}}
    {output 1255 axi_wbb_write_rsp {1}}
    {output 1220 axi_wbb_write_rsp_valid {}}
    {output 910 axi_write_err_event {45-83}}
    {output 930 axi_write_err_event {85}}
    {output 935 axi_write_err_event {8-9}}
    {output 940 axi_write_err_event {43-44 84}}
    {output 945 axi_write_err_event {16-21}}
    {output 1020 axi_write_err_event {0-7 10-15 22-42 86-89}}
    {input 1155 mshr_axi_read_req {0-8 10-16 18-19 21-24 26-29 31-40}}
    {input 1160 mshr_axi_read_req {41-42 44-46}}
    {input 1165 mshr_axi_read_req {9 17 20 25 30 43 47}}
    {input 885 mshr_axi_read_req_valid {}}
    {input 1555 mshr_axi_read_rsp_ready {}}
    {input 760 wbb_axi_write_req {584 589 591-594 609 613 625}}
    {input 765 wbb_axi_write_req {585-588 590 595-608 610-612 614-624}}
    {input 800 wbb_axi_write_req {0-583}}
    {input 960 wbb_axi_write_req {626-630}}
    {input 965 wbb_axi_write_req {631}}
    {input 545 wbb_axi_write_req_valid {}}
  }
  sfl_data_array {
    {output 935 data_err_event {86}}
    {output 955 data_err_event {0 11-12 85 87}}
    {output 960 data_err_event {28-39 43-84}}
    {output 965 data_err_event {1-4 8-10 13-15}}
    {output 1020 data_err_event {5-7 16-27 40-42 88}}
    {output 1050 data_err_event {89}}
    {output 1135 data_ingress_wdb_free_p5 {0-4}}
    {output 1140 data_ingress_wdb_free_p5 {5}}
    {output 1010 data_ingress_wdb_read_p4 {0-4}}
    {output 1565 data_ingress_wdb_read_p4 {5}}
    {output 1110 data_mshr_fill_ready {}}
    {output 1580 data_pipe_stall_req {}}
    {output 290 data_rsp_push_p5 {10 24 39 70}}
    {output 305 data_rsp_push_p5 {11}}
    {output 310 data_rsp_push_p5 {25 56}}
    {output 315 data_rsp_push_p5 {40 54-55 68 71}}
    {output 320 data_rsp_push_p5 {22 37 53}}
    {output 325 data_rsp_push_p5 {62-63}}
    {output 330 data_rsp_push_p5 {15-16 18 23 27 30-33 38 42 45-48 58 64 69}}
    {output 335 data_rsp_push_p5 {9 12 17 61}}
    {output 340 data_rsp_push_p5 {19 34 65}}
    {output 345 data_rsp_push_p5 {84 86}}
    {output 350 data_rsp_push_p5 {8 13 21 29 35-36 43-44 59-60 66-67}}
    {output 355 data_rsp_push_p5 {14 20 28 98 184 199 312}}
    {output 360 data_rsp_push_p5 {73 99 102-103 136 139 143 145 149 153-155 160 164 168-169 171-173 175 190-191 272-273 284-285 287 297-298 300 302-303 313 318-319}}
    {output 365 data_rsp_push_p5 {1 144 147-148 150 174 189 268-269 281 286 288 299 301 314 317}}
    {output 370 data_rsp_push_p5 {41 76 85 92 97 100 107 140 156-157 170 180 183 188 192 276 279-280 289 292-295}}
    {output 375 data_rsp_push_p5 {26 50-52 77 82 91 105-106 112 121-123 128 137-138 151-152 166-167 177-179 181-182 267 271 296 304 306-307 310-311 320 327}}
    {output 380 data_rsp_push_p5 {72 163 165 176 305 308-309}}
    {output 385 data_rsp_push_p5 {57 80-81 95-96 110-111 113 116 126-127 162}}
    {output 390 data_rsp_push_p5 {49 74 83 87-88 101 114-115 117-119 158-159 270 282-283 315-316 333-334 347-348 359 363 390}}
    {output 395 data_rsp_push_p5 {141-142 146 161 185-187 195-197 241 332 336 338 342-344 346 351-353 357 361 364 366 368 379 382 469 500}}
    {output 400 data_rsp_push_p5 {4 193-194 198 243 256 264-266 274-275 278 330 358 388 391 456 461-462 475-477 484 490-492 506 508}}
    {output 405 data_rsp_push_p5 {75 78-79 89-90 93-94 104 108-109 120 124-125 135 209 224 239 242 246-247 277 290-291 322-324 326 367 384 466-468 481-483 496 498 512}}
    {output 410 data_rsp_push_p5 {0 202 216 218 233 255 321 325 397 410-411 413 425-426 441 443-444 499}}
    {output 415 data_rsp_push_p5 {130-131 133 207-208 221 223 230-231 238 252 393-394 396 406 408-409 421 423 438 452 454 457 478 493 497}}
    {output 420 data_rsp_push_p5 {129 132 134 201 206 210-211 215 222 226-227 236 249 254 329 331 340-341 345 349 355-356 360 362 369-370 373 376-378 380 386-387 389 401-402 415-416 429-432 437 446-447 459 463 488 509}}
    {output 425 data_rsp_push_p5 {203 212 214 225 232 237 240 253 339 354 385 400 405 420 428 439 470-471 473 486 501-503}}
    {output 430 data_rsp_push_p5 {200 213 228-229 244-245 337 365 383 392 398 404 450-451 458 460 472 474 485 487 489 504-505 507}}
    {output 435 data_rsp_push_p5 {2 328 335 371-372 374-375 418-419 442 449 464-465 494 510-511}}
    {output 440 data_rsp_push_p5 {3 217 219 248 263 350 381 412 424 427 440 479-480 495}}
    {output 445 data_rsp_push_p5 {7 204-205 234 250 395 403 407 422 434-436 453 455}}
    {output 450 data_rsp_push_p5 {220 235 251 260}}
    {output 455 data_rsp_push_p5 {257 261 399 414 417 445 448 516-517 519}}
    {output 460 data_rsp_push_p5 {259 433 513 518}}
    {output 465 data_rsp_push_p5 {5 514-515}}
    {output 475 data_rsp_push_p5 {6}}
    {output 480 data_rsp_push_p5 {262}}
    {output 485 data_rsp_push_p5 {258}}
    {output 870 data_rsp_push_p5 {533}}
    {output 950 data_rsp_push_p5 {520-532}}
    {output 1040 data_rsp_push_valid_p5 {}}
    {output 240 data_wbb_data_p5 {74 103}}
    {output 245 data_wbb_data_p5 {88 134}}
    {output 250 data_wbb_data_p5 {89}}
    {output 255 data_wbb_data_p5 {75 86 104 118 120 135}}
    {output 265 data_wbb_data_p5 {73 80 82 94 101-102 106 112 117 119 128 132}}
    {output 270 data_wbb_data_p5 {79 81 87 91 95-97 109 111 122 126-127 129 133}}
    {output 275 data_wbb_data_p5 {76 110 125}}
    {output 280 data_wbb_data_p5 {83-84 98 100 130 148 150}}
    {output 285 data_wbb_data_p5 {72 77 85 93 99 107-108 123-124 131 137 163 236 348 377}}
    {output 290 data_wbb_data_p5 {1 78 92 162 166-167 203 207 209 213 217 224 228 232 237 239 248 254-255 263 349 361-362 364 376}}
    {output 295 data_wbb_data_p5 {105 115 136 141 186-187 200 208 211-212 218-219 233 235 238 241 245-247 253 332-333 336-337 345 350-352 363 365-368 378 381-383}}
    {output 300 data_wbb_data_p5 {90 121 140 144 146 149 155-156 161 164 169-171 176 180 185 191-192 202 204 214-216 220-221 226 229 231 234 242-244 252 256 331 340 343-344 353 356-360 370-371 374-375 384 391}}
    {output 305 data_wbb_data_p5 {113-114 116 174 190 201 227 230 240 259 335 369 372-373 397-398 411 428 454}}
    {output 310 data_wbb_data_p5 {4 145 159-160 175 177-179 181-183 334 346-347 379-380 396 400 412 548}}
    {output 315 data_wbb_data_p5 {138 147 151-152 165 205-206 210 222-223 225 249-251 260-261 305-306 310-311 402 406-408 410 415-417 421 423 425 427 430 432 443 446 520 533 540 564}}
    {output 320 data_wbb_data_p5 {139 142-143 153-154 157-158 168 172-173 184 188-189 199 257-258 262 294-295 307 320 328-330 338-339 341-342 354-355 394 422 431 448 452 455 460 525-526 531-532 539 541 546-547 554-556 562 570 572}}
    {output 325 data_wbb_data_p5 {0 265-266 273 279-280 282 288 290 297 303 319 385-390 461 464-465 473-475 477 489-490 505 507-508 516 530 545 560 563 576}}
    {output 330 data_wbb_data_p5 {193-198 270-272 275 285 287 291 293 300 302 316 457-458 470 472 485 487 501-502 518 521 523 527 542 552 557 561 565 573}}
    {output 335 data_wbb_data_p5 {267 274 276 278 286 289 296 304 313 317-318 393 395 403-405 409 413 418-420 424 426 433-435 437 439-442 444 449-451 453 466 469 479-480 484 493-496 510-511 534-535 537 550 566-567}}
    {output 340 data_wbb_data_p5 {3 264 277 281 292 301 308-309 312 327 392 401 414 429 436 445 447 456 459 462 468 482-483 492 503 506 513-515 519 522 524 536 538 549 551 553 558 568-569 571}}
    {output 345 data_wbb_data_p5 {2 283 399 438 476 504 528-529 543-544 559 574-575}}
    {output 350 data_wbb_data_p5 {7 268-269 298 314 463 467 471 478 486 488 491 497-500 517}}
    {output 355 data_wbb_data_p5 {5 284 299 315 321 324-325 481 512 580-581 583}}
    {output 360 data_wbb_data_p5 {6 323 509 577-579 582}}
    {output 370 data_wbb_data_p5 {326}}
    {output 375 data_wbb_data_p5 {322}}
    {output 615 data_wbb_data_p5 {8-71}}
    {output 950 data_wbb_data_p5 {584-588}}
    {output 1045 data_wbb_data_p5 {589}}
    {input 705 ingress_wdb_rdata {8-9 16 24 32 40-43 48 59 64}}
    {input 710 ingress_wdb_rdata {10-11 65-67}}
    {input 715 ingress_wdb_rdata {33-34}}
    {input 720 ingress_wdb_rdata {25 28-29 35}}
    {input 725 ingress_wdb_rdata {13 15 17 23 26-27 30-31 39 44-47 49 55-56 60 71}}
    {input 730 ingress_wdb_rdata {12 14 18-22 36-38 50-54 57-58 61-63 68-70}}
    {input 745 ingress_wdb_rdata {2}}
    {input 750 ingress_wdb_rdata {4}}
    {input 755 ingress_wdb_rdata {0-1 5-7 72 75-79 83 85 87-88 90-93 95-99 101 105 107-111 114 116-117 119 122-127 131-134 138-140 142-143 145-147 149 151-162 164-173 175-178 181-185 188-189 192-198 200-201 203-225 227-228 230-235 237-240 242-244 248-258 260-264 266-278 280 282-289 291-292 296-305 307-309 313-326 328-347 349-351 353-367 369-376 378-395 399 401 403-406 408-410 413 415-427 429-431 433-434 436-438 440-444 446-453 455-458 461-462 466-477 479-496 498-515 517-518 521-526 528-539 541-542 545-547 549-558 560-564 566-577 580-583}}
    {input 760 ingress_wdb_rdata {3}}
    {input 765 ingress_wdb_rdata {73-74 80-82 84 86 89 94 100 102-104 106 112-113 115 118 120-121 128-130 135-137 141 144 148 150 163 174 179-180 186-187 190-191 199 202 226 229 236 241 245-247 259 265 279 281 290 293-295 306 310-312 327 348 352 368 377 396-398 400 402 407 411-412 414 428 432 435 439 445 454 459-460 463-465 478 497 516 519-520 527 540 543-544 548 559 565 578-579}}
    {input 370 mshr_data_fill {522}}
    {input 375 mshr_data_fill {520-521 523}}
    {input 430 mshr_data_fill {532}}
    {input 665 mshr_data_fill {40 64 139 152 160 447-448}}
    {input 670 mshr_data_fill {31 82 88 93 95-97 99 103-104 108 111 114 126 142 153 158 161 165 176 182 202 216-217 222-225 231 256 261 279 285 289 314 316-320 368 376 409 415-418 420 422-423 426 428 431 445-446}}
    {input 675 mshr_data_fill {8 18 21 25 28-29 33 35-36 38-39 43-44 46-47 51-52 56-60 62 66 70 75 83 85-87 90-91 98 100 102 106 110 112 116-117 119-120 122 127-128 131 135 146 148-151 156-157 159 166-168 179-181 184 192-193 200 206 209 213-214 218-219 221 226 228-229 234 236 238-239 242 244-248 252 257 259 262-263 265 267 271 274 276-278 290 293-294 296 298 300-304 307-310 312 321 325-328 333-334 340 345 353 355 360 363 365-367 375 380 382 384 387 389-391 394 402 405 407-408 412 424 434 437-439 453-455 459 462 464 466 469 471 473 476-479 483 490-492 495-496 499 502-504 508 510 515 517-519}}
    {input 680 mshr_data_fill {10 20 24 30 37 42 48 50 74 92 129 133 140 145 162 175 186-187 190-191 194 198 208 215 227 230 241 243 258 264 272-273 286-287 291 295 299 406 430 472 481 486 494 509 513}}
    {input 690 mshr_data_fill {11 138 507}}
    {input 695 mshr_data_fill {23 27 45 53 63 69 71 78 80 89 124 136-137 164 171-172 174 183 188 210 250 281 306 315 331 336-338 343 351-352 358-359 383 395 401 414 419 421 440-442 444 461}}
    {input 700 mshr_data_fill {12-14 16-17 19 22 34 54 67 76 81 84 94 107 109 113 115 118 121 123 130 134 144 154-155 178 195 197 199 201 203 205 207 211-212 220 233 251 255 260 270 275 280 283-284 292 297 305 311 313 324 341 344 347-349 357 369 371 379 381 385 388 393 397-399 403-404 411 427 432 436 451-452 457 465 468 470 480 482 488-489 501 506 511-512 516}}
    {input 705 mshr_data_fill {26 65 101 170 266 288 361 364 373 449-450 458 467 475 484 487 514}}
    {input 715 mshr_data_fill {32 72 173 189 329-330 350 429 505}}
    {input 720 mshr_data_fill {41 61 68 77 105 125 132 141 143 147 177 185 196 232 237 240 268 282 339 342 400 413 425 433 443 456 498 500}}
    {input 725 mshr_data_fill {49 55 73 79 163 204 253-254 322-323 332 354 356 372 374 377-378 386 396}}
    {input 730 mshr_data_fill {1-2 5-6 370 410 435 460 463}}
    {input 735 mshr_data_fill {3-4}}
    {input 740 mshr_data_fill {9 15 485 493}}
    {input 745 mshr_data_fill {169 235 249 335 346 392 497}}
    {input 750 mshr_data_fill {269 474}}
    {input 755 mshr_data_fill {7}}
    {input 770 mshr_data_fill {362}}
    {input 775 mshr_data_fill {0}}
    {input 875 mshr_data_fill {524-529 531}}
    {input 895 mshr_data_fill {530}}
    {input 1030 pipe_data_cmd_p3 {26-30}}
    {input 1035 pipe_data_cmd_p3 {1-12}}
    {input 1065 pipe_data_cmd_p3 {86}}
    {input 1085 pipe_data_cmd_p3 {0 84}}
    {input 1090 pipe_data_cmd_p3 {79}}
    {input 1095 pipe_data_cmd_p3 {80-83 85}}
    {input 1130 pipe_data_cmd_p3 {24}}
    {input 1180 pipe_data_cmd_p3 {13}}
    {input 1210 pipe_data_cmd_p3 {15}}
    {input 1345 pipe_data_cmd_p3 {17}}
    {input 1350 pipe_data_cmd_p3 {18-20}}
    {input 1365 pipe_data_cmd_p3 {16}}
    {input 1515 pipe_data_cmd_p3 {32}}
    {input 1530 pipe_data_cmd_p3 {21}}
    {input 1540 pipe_data_cmd_p3 {77}}
    {input 1545 pipe_data_cmd_p3 {14 22-23 87}}
    {input 1550 pipe_data_cmd_p3 {78}}
    {input 1555 pipe_data_cmd_p3 {25 31}}
    {input 1570 pipe_data_cmd_p3 {75-76}}
    {input 1610 pipe_data_cmd_p3 {47-48}}
    {input 1615 pipe_data_cmd_p3 {41-45}}
    {input 1620 pipe_data_cmd_p3 {46}}
    {input 1625 pipe_data_cmd_p3 {39-40}}
    {input 1630 pipe_data_cmd_p3 {33-37}}
    {input 1635 pipe_data_cmd_p3 {38 49-74}}
    {input 995 pipe_stall {}}
  }
  sfl_err_rec {
    {input 930 err_events {269}}
    {input 935 err_events {629}}
    {input 955 err_events {365}}
    {input 960 err_events {0-15 28-31 40-42 101-105 130-132 177 185-187 196-207 220-222 268 270-301 313-357 360-364 366-367 370-375 382-402 445 447-457 460-465 472-492 536-624 626 630-637 641-645 658-672 715 717}}
    {input 965 err_events {359}}
    {input 975 err_events {719}}
    {input 990 err_events {89}}
    {input 1015 err_events {181-184}}
    {input 1020 err_events {16-27 32-39 85 87 175 188-190 193-195 212-219 223-264 310 625 638-640 646-657 673-714}}
    {input 1025 err_events {43-84 180 191-192 208-211 265 267 302-309 311-312}}
    {input 1035 err_events {376-381 466-471}}
    {input 1040 err_events {86 368-369 493-494 534}}
    {input 1045 err_events {266 458-459 627-628}}
    {input 1050 err_events {403 444 535}}
    {input 1055 err_events {358 716}}
    {input 1060 err_events {446}}
    {input 1065 err_events {88 129}}
    {input 1070 err_events {495-524}}
    {input 1075 err_events {525-533 718}}
    {input 1085 err_events {127 404-443}}
    {input 1090 err_events {122}}
    {input 1095 err_events {125 128}}
    {input 1100 err_events {98-100 123-124 126}}
    {input 1110 err_events {96}}
    {input 1115 err_events {90 97 106-112 117 133-134 178}}
    {input 1120 err_events {176}}
    {input 1130 err_events {118-121}}
    {input 1135 err_events {135-144 147-149 152 158-159 162 166 168-170}}
    {input 1140 err_events {145-146 150 165 167 171-174}}
    {input 1150 err_events {151 153-157 160-161 163-164}}
    {input 1155 err_events {113-116}}
    {input 1170 err_events {91-95}}
    {input 1300 err_events {179}}
    {output 970 err_regs_status {39}}
    {output 975 err_regs_status {24 35 40-41 43 99}}
    {output 980 err_regs_status {37 102 120}}
    {output 985 err_regs_status {13 30 56}}
    {output 990 err_regs_status {5 15 17 21 31 42 118}}
    {output 995 err_regs_status {6 16 22 29 34 88 117 124}}
    {output 1000 err_regs_status {2 20 33 48 65 71 79 90 93 101 107 111 126}}
    {output 1005 err_regs_status {12 14 32 38 62 83 96 130-131}}
    {output 1010 err_regs_status {18-19 28 57 59 85-86 95 97 100 122-123}}
    {output 1015 err_regs_status {8 36 58 98 104 121}}
    {output 1020 err_regs_status {4 44 49 52 60-61 66 84 87 92 94 103 108 127}}
    {output 1025 err_regs_status {0 11 45-46 54 64 68 74-75 89 105}}
    {output 1030 err_regs_status {47 63 67 72 78 82}}
    {output 1035 err_regs_status {1 3 9 25 51 69 81 129}}
    {output 1040 err_regs_status {10 26 55 70 73 76 91 115 119 125}}
    {output 1045 err_regs_status {7 23 112 116 128}}
    {output 1050 err_regs_status {106}}
    {output 1055 err_regs_status {27 50 77 110 113-114}}
    {output 1060 err_regs_status {109}}
    {output 1065 err_regs_status {53 80}}
    {input 775 regs_err_ctrl {17}}
    {input 790 regs_err_ctrl {2 13}}
    {input 810 regs_err_ctrl {5 8}}
    {input 820 regs_err_ctrl {6-7 12}}
    {input 830 regs_err_ctrl {1 4 9-11}}
    {input 875 regs_err_ctrl {3}}
    {input 970 regs_err_ctrl {15}}
    {input 985 regs_err_ctrl {14}}
    {input 990 regs_err_ctrl {0}}
    {input 1120 regs_err_ctrl {19}}
    {input 1130 regs_err_ctrl {30}}
    {input 1150 regs_err_ctrl {22 25 29}}
    {input 1155 regs_err_ctrl {26-28}}
    {input 1160 regs_err_ctrl {18 23-24}}
    {input 1165 regs_err_ctrl {16}}
    {input 1170 regs_err_ctrl {21}}
    {input 1190 regs_err_ctrl {20}}
  }
  sfl_ingress {
    {input 840 data_ingress_wdb_free_p5 {5}}
    {input 845 data_ingress_wdb_free_p5 {0-4}}
    {input 415 data_ingress_wdb_read_p4 {5}}
    {input 975 data_ingress_wdb_read_p4 {0-4}}
    {output 920 ingress_err_event {88}}
    {output 940 ingress_err_event {86}}
    {output 955 ingress_err_event {43-84}}
    {output 960 ingress_err_event {16-27 85}}
    {output 965 ingress_err_event {32-39 87}}
    {output 990 ingress_err_event {89}}
    {output 1020 ingress_err_event {0-15 28-31 40-42}}
    {output 315 ingress_maint_op_taken {}}
    {output 1060 ingress_mshr_wdb_grant {}}
    {output 705 ingress_pipe_op_p0 {64}}
    {output 735 ingress_pipe_op_p0 {59-63 65-68 72-77 82-93}}
    {output 750 ingress_pipe_op_p0 {69-71}}
    {output 860 ingress_pipe_op_p0 {140 142}}
    {output 875 ingress_pipe_op_p0 {143}}
    {output 885 ingress_pipe_op_p0 {54-55}}
    {output 890 ingress_pipe_op_p0 {141}}
    {output 895 ingress_pipe_op_p0 {144}}
    {output 910 ingress_pipe_op_p0 {3}}
    {output 915 ingress_pipe_op_p0 {28-51 53 139}}
    {output 920 ingress_pipe_op_p0 {52}}
    {output 930 ingress_pipe_op_p0 {0-2}}
    {output 975 ingress_pipe_op_p0 {78-81 110-111 118-133 135}}
    {output 980 ingress_pipe_op_p0 {112-117 134 136-137}}
    {output 995 ingress_pipe_op_p0 {138}}
    {output 1025 ingress_pipe_op_p0 {101 109}}
    {output 1035 ingress_pipe_op_p0 {94-100 102-108}}
    {output 1190 ingress_pipe_op_p0 {11}}
    {output 1200 ingress_pipe_op_p0 {8-10}}
    {output 1220 ingress_pipe_op_p0 {4-7}}
    {output 1225 ingress_pipe_op_p0 {19}}
    {output 1230 ingress_pipe_op_p0 {27}}
    {output 1235 ingress_pipe_op_p0 {12-18}}
    {output 1240 ingress_pipe_op_p0 {20-26 57}}
    {output 1245 ingress_pipe_op_p0 {56}}
    {output 1285 ingress_pipe_op_p0 {58 145}}
    {output 1295 ingress_pipe_op_p0 {146}}
    {output 1620 ingress_pipe_stall_req {}}
    {output 905 ingress_req_err_event {88}}
    {output 925 ingress_req_err_event {86}}
    {output 960 ingress_req_err_event {8-10 16-27 43-84}}
    {output 1005 ingress_req_err_event {89}}
    {output 1020 ingress_req_err_event {0-7 11-15 28-42 85 87}}
    {output 1215 ingress_wdb_rdata {73-74 80-82 84 86 89 94 100 102-104 106 112-113 115 118 120-121 128-130 135-137 141 144 148 150 163 174 179-180 186-187 190-191 199 202 226 229 236 241 245-247 259 265 279 281 290 293-295 306 310-312 327 348 352 368 377 396-398 400 402 407 411-412 414 428 432 435 439 445 454 459-460 463-465 478 497 516 519-520 527 540 543-544 548 559 565 578-579}}
    {output 1220 ingress_wdb_rdata {3}}
    {output 1225 ingress_wdb_rdata {0-1 5-7 72 75-79 83 85 87-88 90-93 95-99 101 105 107-111 114 116-117 119 122-127 131-134 138-140 142-143 145-147 149 151-162 164-173 175-178 181-185 188-189 192-198 200-201 203-225 227-228 230-235 237-240 242-244 248-258 260-264 266-278 280 282-289 291-292 296-305 307-309 313-326 328-347 349-351 353-367 369-376 378-395 399 401 403-406 408-410 413 415-427 429-431 433-434 436-438 440-444 446-453 455-458 461-462 466-477 479-496 498-515 517-518 521-526 528-539 541-542 545-547 549-558 560-564 566-577 580-583}}
    {output 1230 ingress_wdb_rdata {4}}
    {output 1235 ingress_wdb_rdata {2}}
    {output 1250 ingress_wdb_rdata {14 19-22 36-38 51-54 57-58 62-63 68-70}}
    {output 1255 ingress_wdb_rdata {12-13 15 17-18 23 27 31 39 44-47 49-50 55-56 60-61 71}}
    {output 1260 ingress_wdb_rdata {25-26 28-30}}
    {output 1265 ingress_wdb_rdata {33-35}}
    {output 1270 ingress_wdb_rdata {10 65-67}}
    {output 1275 ingress_wdb_rdata {8-9 11 16 24 32 40-43 48 59 64}}
    {input 845 maint_ingress_init_done {}}
    {input 605 maint_ingress_op {58}}
    {input 655 maint_ingress_op {19 27}}
    {input 660 maint_ingress_op {18 20-21 26 57}}
    {input 665 maint_ingress_op {24}}
    {input 670 maint_ingress_op {56}}
    {input 675 maint_ingress_op {12-13}}
    {input 680 maint_ingress_op {16 22 25}}
    {input 685 maint_ingress_op {23}}
    {input 690 maint_ingress_op {4 11}}
    {input 695 maint_ingress_op {5 8 10 14}}
    {input 700 maint_ingress_op {17}}
    {input 705 maint_ingress_op {15}}
    {input 710 maint_ingress_op {6}}
    {input 715 maint_ingress_op {9}}
    {input 720 maint_ingress_op {7}}
    {input 1090 maint_ingress_op {0-3}}
    {input 1120 maint_ingress_op {28-29 39}}
    {input 1125 maint_ingress_op {30-38 40-47}}
    {input 1135 maint_ingress_op {48-55}}
    {input 745 maint_ingress_op_valid {}}
    {input 810 mshr_ingress_wdb_free {5}}
    {input 830 mshr_ingress_wdb_free {0 2-3}}
    {input 835 mshr_ingress_wdb_free {1 4}}
    {input 635 mshr_ingress_wdb_read {5}}
    {input 1105 mshr_ingress_wdb_read {0-4}}
    {input 880 pipe_ingress_hold {}}
    {input 1050 pipe_ingress_outcome_p3 {11-15}}
    {input 1120 pipe_ingress_outcome_p3 {0}}
    {input 1160 pipe_ingress_outcome_p3 {1}}
    {input 1180 pipe_ingress_outcome_p3 {2}}
    {input 1260 pipe_ingress_outcome_p3 {3}}
    {input 1290 pipe_ingress_outcome_p3 {5}}
    {input 1330 pipe_ingress_outcome_p3 {4}}
    {input 1350 pipe_ingress_outcome_p3 {16}}
    {input 1400 pipe_ingress_outcome_p3 {7}}
    {input 1420 pipe_ingress_outcome_p3 {8}}
    {input 1450 pipe_ingress_outcome_p3 {6}}
    {input 1465 pipe_ingress_outcome_p3 {10}}
    {input 1530 pipe_ingress_outcome_p3 {9}}
    {input 995 pipe_stall {}}
    {input 525 wake {3-4 19-20 35-36 51-52}}
    {input 530 wake {12 28 44 60}}
    {input 535 wake {6-8 13 15-16 22-24 29 31-32 38-40 45 47-48 54-56 61 63-64}}
    {input 540 wake {5 21 37 53}}
    {input 545 wake {10 14 17-18 25-26 30 33-34 41-42 46 50 58 62 65-66}}
    {input 550 wake {9 11 27 43 49 57 59}}
    {input 640 wake {115}}
    {input 650 wake {75}}
    {input 655 wake {84 99}}
    {input 660 wake {79 100 104 108 116}}
    {input 665 wake {76 80-81 87-88 92 107 119}}
    {input 670 wake {67 83 85-86 95-96 103 112 117-118 120-121 129}}
    {input 675 wake {77-78 93 102 111 114}}
    {input 680 wake {74 89-90 94 97 106}}
    {input 685 wake {101 105 109-110 113 122 127-128}}
    {input 690 wake {91}}
    {input 695 wake {68 71-72}}
    {input 700 wake {70}}
    {input 705 wake {69 73}}
    {input 710 wake {125}}
    {input 715 wake {98}}
    {input 720 wake {82 126 130}}
    {input 725 wake {123}}
    {input 745 wake {124}}
    {input 750 wake {1}}
    {input 755 wake {0}}
    {input 950 wake {2}}
  }
  sfl_maint {
    {input 435 cfg_live {69-70}}
    {input 480 cfg_live {66}}
    {input 505 cfg_live {68}}
    {input 515 cfg_live {65}}
    {input 520 cfg_live {64}}
    {input 540 cfg_live {67}}
    {input 875 cfg_live {33 48-49 51}}
    {input 880 cfg_live {32 38 40-41 43 57-59}}
    {input 885 cfg_live {16 19 35 46 50 56}}
    {input 890 cfg_live {0-1 3 6 8-9 11 18 24-27}}
    {input 895 cfg_live {14 17}}
    {input 905 cfg_live {34 52-53}}
    {input 910 cfg_live {36-37 42 44-45 54-55 60-61 63}}
    {input 915 cfg_live {20-21 29 39 47 62}}
    {input 920 cfg_live {2 4-5 10 12-13 22-23 28 31}}
    {input 925 cfg_live {7 15 30}}
    {input 1665 ingress_maint_op_taken {}}
    {output 1140 maint_ingress_init_done {}}
    {output 850 maint_ingress_op {48-55}}
    {output 860 maint_ingress_op {28-47}}
    {output 890 maint_ingress_op {3}}
    {output 895 maint_ingress_op {0-2}}
    {output 1260 maint_ingress_op {7}}
    {output 1265 maint_ingress_op {9}}
    {output 1270 maint_ingress_op {6}}
    {output 1280 maint_ingress_op {15}}
    {output 1285 maint_ingress_op {5 8 14 17}}
    {output 1290 maint_ingress_op {4 10-11}}
    {output 1295 maint_ingress_op {23}}
    {output 1300 maint_ingress_op {16 22 25}}
    {output 1305 maint_ingress_op {12-13}}
    {output 1310 maint_ingress_op {56}}
    {output 1315 maint_ingress_op {24}}
    {output 1320 maint_ingress_op {18 20-21 26 57}}
    {output 1325 maint_ingress_op {19 27}}
    {output 1375 maint_ingress_op {58}}
    {output 1235 maint_ingress_op_valid {}}
    {output 1015 maint_pred_flush {0-1}}
    {output 1045 maint_pred_flush {2}}
    {output 1230 maint_sampler_rotate {}}
    {output 980 maint_status {40}}
    {output 1000 maint_status {0}}
    {output 1020 maint_status {23 35}}
    {output 1030 maint_status {1 29 34}}
    {output 1035 maint_status {27 36}}
    {output 1040 maint_status {37-38}}
    {output 1045 maint_status {19 28}}
    {output 1050 maint_status {22}}
    {output 1055 maint_status {24}}
    {output 1060 maint_status {18 21 30}}
    {output 1070 maint_status {26 31}}
    {output 1075 maint_status {20 25 32}}
    {output 1080 maint_status {2 4-5 13}}
    {output 1085 maint_status {3 9 12 16-17}}
    {output 1090 maint_status {6-8 10-11 14-15}}
    {output 1120 maint_status {33}}
    {output 1595 maint_status {39}}
    {input 1210 pipe_maint_outcome_p3 {19}}
    {input 1380 pipe_maint_outcome_p3 {4 6}}
    {input 1385 pipe_maint_outcome_p3 {3}}
    {input 1395 pipe_maint_outcome_p3 {5}}
    {input 1410 pipe_maint_outcome_p3 {1}}
    {input 1420 pipe_maint_outcome_p3 {18}}
    {input 1425 pipe_maint_outcome_p3 {2}}
    {input 1455 pipe_maint_outcome_p3 {8-13}}
    {input 1460 pipe_maint_outcome_p3 {0 15}}
    {input 1520 pipe_maint_outcome_p3 {16}}
    {input 1530 pipe_maint_outcome_p3 {17}}
    {input 1555 pipe_maint_outcome_p3 {14}}
    {input 1585 pipe_maint_outcome_p3 {7}}
    {input 1020 pred_init_done {}}
    {input 1005 pred_maint_flush_done {}}
    {input 785 regs_maint_cmd {7}}
    {input 795 regs_maint_cmd {6}}
    {input 845 regs_maint_cmd {8-9}}
    {input 1000 regs_maint_cmd {10}}
    {input 1005 regs_maint_cmd {4-5 11-12 14-17}}
    {input 1010 regs_maint_cmd {13}}
    {input 1020 regs_maint_cmd {18-22 24-39 42-57 63}}
    {input 1025 regs_maint_cmd {23 40-41 58-59}}
    {input 1045 regs_maint_cmd {60 62}}
    {input 1050 regs_maint_cmd {61}}
    {input 1170 regs_maint_cmd {64}}
    {input 1365 regs_maint_cmd {0}}
    {input 1375 regs_maint_cmd {2-3}}
    {input 1390 regs_maint_cmd {1}}
    {input 1015 sampler_init_done {}}
    {input 1015 wbb_tracker_busy {1-4 6-7 9-10 12-14 16-21 23 25-29 34-35 40 42 44 46-47 55 57 59}}
    {input 1020 wbb_tracker_busy {5 22 33 41 43 45 48-50 52-54 56 58 60}}
    {input 1025 wbb_tracker_busy {0 11 24 31 36-39 61-63}}
    {input 1030 wbb_tracker_busy {8 15 30 32 51}}
    {input 910 wbb_tracker_error {19 31 40 47}}
    {input 915 wbb_tracker_error {0 3 9 11-14 22-23 27-29 36-38 41 44-46 48 50 52 57 59-60 63}}
    {input 920 wbb_tracker_error {2 5 20 62}}
    {input 930 wbb_tracker_error {21 25 53}}
    {input 935 wbb_tracker_error {1 4 6-7 10 15 18 24 30 32-35 39 42-43 49 56 58 61}}
    {input 940 wbb_tracker_error {8 16-17 26 51 54-55}}
    {input 525 wbb_tracker_freed {0-1 16-17 32-33 48-49}}
    {input 530 wbb_tracker_freed {9 25 41 57}}
    {input 535 wbb_tracker_freed {3-5 10 12-13 19-21 26 28-29 35-37 42 44-45 51-53 58 60-61}}
    {input 540 wbb_tracker_freed {2 18 34 50}}
    {input 545 wbb_tracker_freed {7 11 14-15 22-23 27 30-31 38-39 43 47 55 59 62-63}}
    {input 550 wbb_tracker_freed {6 8 24 40 46 54 56}}
  }
  sfl_mshr {
    {input 915 axi_mshr_accept_tag {0-1}}
    {input 925 axi_mshr_accept_tag {2-3}}
    {input 935 axi_mshr_accept_tag {4}}
    {input 945 axi_mshr_accept_tag {5}}
    {input 985 axi_mshr_accept_valid {}}
    {input 1170 axi_mshr_read_req_ready {}}
    {input 585 axi_mshr_read_rsp {522}}
    {input 590 axi_mshr_read_rsp {524}}
    {input 595 axi_mshr_read_rsp {521}}
    {input 615 axi_mshr_read_rsp {523}}
    {input 620 axi_mshr_read_rsp {525}}
    {input 660 axi_mshr_read_rsp {526}}
    {input 1135 axi_mshr_read_rsp {0}}
    {input 1140 axi_mshr_read_rsp {122 520}}
    {input 1165 axi_mshr_read_rsp {1-8 204-211 215-216 219 223 226 231 234 237-238 255-263 266-268 275 281 284 289 292 295-296 299 302-304 306-309 312-313 321-322 327-328 331 344-346 349-351 355 358-359 363-364 366-369 372-373 376 382-383 391 395-398 401-402 408-411 413-414 418 423 428-429 436-437 441-442 446-447 449-450 455 457-458 474-475 478-483 485 489-490 494-495 497-500 505-506 518-519}}
    {input 1170 axi_mshr_read_rsp {9-121 123-203 212-214 217-218 220-222 224-225 227-230 232-233 235-236 239-254 264-265 269-274 276-280 282-283 285-288 290-291 293-294 297-298 300-301 305 310-311 314-320 323-326 329-330 332-343 347-348 352-354 356-357 360-362 365 370-371 374-375 377-381 384-390 392-394 399-400 403-407 412 415-417 419-422 424-427 430-435 438-440 443-445 448 451-454 456 459-473 476-477 484 486-488 491-493 496 501-504 507-517}}
    {input 590 axi_mshr_read_rsp_valid {}}
    {input 875 data_mshr_fill_ready {}}
    {input 920 ingress_mshr_wdb_grant {}}
    {input 705 ingress_wdb_rdata {8-9 16 24 32 40-43 48 59 64}}
    {input 710 ingress_wdb_rdata {10-11 65-67}}
    {input 715 ingress_wdb_rdata {33-34}}
    {input 720 ingress_wdb_rdata {25 28-29 35}}
    {input 725 ingress_wdb_rdata {13 15 17 23 26-27 30-31 39 44-47 49 55-56 60 71}}
    {input 730 ingress_wdb_rdata {12 14 18-22 36-38 50-54 57-58 61-63 68-70}}
    {input 745 ingress_wdb_rdata {2}}
    {input 750 ingress_wdb_rdata {4}}
    {input 755 ingress_wdb_rdata {0-1 5-7 72 75-79 83 85 87-88 90-93 95-99 101 105 107-111 114 116-117 119 122-127 131-134 138-140 142-143 145-147 149 151-162 164-173 175-178 181-185 188-189 192-198 200-201 203-225 227-228 230-235 237-240 242-244 248-258 260-264 266-278 280 282-289 291-292 296-305 307-309 313-326 328-347 349-351 353-367 369-376 378-395 399 401 403-406 408-410 413 415-427 429-431 433-434 436-438 440-444 446-453 455-458 461-462 466-477 479-496 498-515 517-518 521-526 528-539 541-542 545-547 549-558 560-564 566-577 580-583}}
    {input 760 ingress_wdb_rdata {3}}
    {input 765 ingress_wdb_rdata {73-74 80-82 84 86 89 94 100 102-104 106 112-113 115 118 120-121 128-130 135-137 141 144 148 150 163 174 179-180 186-187 190-191 199 202 226 229 236 241 245-247 259 265 279 281 290 293-295 306 310-312 327 348 352 368 377 396-398 400 402 407 411-412 414 428 432 435 439 445 454 459-460 463-465 478 497 516 519-520 527 540 543-544 548 559 565 578-579}}
    {output 1030 mshr_any_free {}}
    {output 815 mshr_axi_read_req {9 17 20 25 30 43 47}}
    {output 820 mshr_axi_read_req {42 44-46}}
    {output 825 mshr_axi_read_req {0-8 10-16 18-19 21-24 26-29 31-41}}
    {output 1095 mshr_axi_read_req_valid {}}
    {output 425 mshr_axi_read_rsp_ready {}}
    {output 1085 mshr_data_fill {530}}
    {output 1105 mshr_data_fill {524-529 531}}
    {output 1205 mshr_data_fill {0}}
    {output 1210 mshr_data_fill {362}}
    {output 1225 mshr_data_fill {7}}
    {output 1230 mshr_data_fill {474}}
    {output 1235 mshr_data_fill {169 249 269 346 392}}
    {output 1240 mshr_data_fill {9 15 235 335 485 493 497}}
    {output 1250 mshr_data_fill {2-5 370 435 463}}
    {output 1255 mshr_data_fill {1 6 49 55 73 79 163 322 354 378 386 396 410 460}}
    {output 1260 mshr_data_fill {41 61 68 77 105 125 132 141 143 147 177 196 204 232 237 240 253-254 268 282 323 332 339 342 356 372 374 377 400 413 425 433 443 498 500}}
    {output 1265 mshr_data_fill {32 72 173 185 189 329-330 429 456 505}}
    {output 1270 mshr_data_fill {350}}
    {output 1275 mshr_data_fill {65 170 361 373 450 458 467 484}}
    {output 1280 mshr_data_fill {12-14 16-17 19 26 34 54 67 76 81 84 94 101 107 109 113 115 118 121 123 130 134 144 154-155 178 195 197 199 201 203 207 211-212 220 233 251 255 266 280 283-284 288 292 297 305 311 324 341 344 347-349 364 369 371 381 385 388 399 403-404 411 436 449 451-452 457 465 470 475 480 482 487 489 501 506 511-512 514 516}}
    {output 1285 mshr_data_fill {22-23 27 45 53 69 71 78 80 89 136-137 164 171-172 174 183 188 205 210 250 260 270 275 281 306 313 315 331 336-338 343 352 357-359 379 383 393 395 397-398 414 419 421 427 432 440-442 461 468 488}}
    {output 1290 mshr_data_fill {11 63 124 138 351 401 444 507}}
    {output 1300 mshr_data_fill {10 24 37 48 129 133 145 162 175 187 191 194 198 208 230 272 286-287 481 494}}
    {output 1305 mshr_data_fill {8 20 25 28-30 33 35-36 38-39 42-44 46-47 50-52 56-59 66 70 74-75 83 85-87 90-92 98 100 102 106 112 116-117 119-120 122 127-128 131 135 140 146 148-151 157 159 166-168 179-181 184 186 190 192-193 200 209 213-215 226-229 234 238-239 241-248 252 257-259 262-265 267 271 273-274 276 278 290-291 293-295 298-304 307-310 312 321 326-328 333-334 340 345 353 355 360 363 365-366 380 382 384 387 389-391 394 405-408 412 430 434 437 439 453-455 459 462 464 466 469 471-473 476-479 483 486 490-492 495-496 499 502-504 508-510 513 515 517-519}}
    {output 1310 mshr_data_fill {18 21 31 60 62 82 88 95-97 99 103-104 108 110-111 114 126 142 153 156 158 161 165 176 182 202 206 216-219 221-225 231 236 256 261 277 279 285 289 296 314 316-320 325 367-368 375-376 402 409 415-418 420 422-424 426 428 431 438 445-446}}
    {output 1315 mshr_data_fill {40 64 93 139 152 160 447-448}}
    {output 1555 mshr_data_fill {532}}
    {output 1605 mshr_data_fill {520-521 523}}
    {output 1610 mshr_data_fill {522}}
    {output 1240 mshr_freed {57}}
    {output 1255 mshr_freed {56}}
    {output 1260 mshr_freed {15 63}}
    {output 1265 mshr_freed {31 59}}
    {output 1270 mshr_freed {58}}
    {output 1275 mshr_freed {2}}
    {output 1280 mshr_freed {3 6}}
    {output 1285 mshr_freed {1 5}}
    {output 1290 mshr_freed {4 24}}
    {output 1295 mshr_freed {34 42-43 46 60-61}}
    {output 1300 mshr_freed {7 22-23 27 30 38 55}}
    {output 1305 mshr_freed {10-11 26 35 39 44 47}}
    {output 1310 mshr_freed {0 18-19 28-29 45 51 53-54}}
    {output 1315 mshr_freed {9 13-14 16 20-21 25 36 40 50 52 62}}
    {output 1320 mshr_freed {12 33 37 49}}
    {output 1325 mshr_freed {17 32 41}}
    {output 1330 mshr_freed {8}}
    {output 1340 mshr_freed {48}}
    {output 1145 mshr_ingress_wdb_free {1 4}}
    {output 1150 mshr_ingress_wdb_free {0 2}}
    {output 1155 mshr_ingress_wdb_free {3}}
    {output 1170 mshr_ingress_wdb_free {5}}
    {output 875 mshr_ingress_wdb_read {4}}
    {output 880 mshr_ingress_wdb_read {0-3}}
    {output 1345 mshr_ingress_wdb_read {5}}
    {output 1555 mshr_pipe_free_count {0}}
    {output 1565 mshr_pipe_free_count {3}}
    {output 1570 mshr_pipe_free_count {2}}
    {output 1590 mshr_pipe_free_count {1 4-5}}
    {output 1600 mshr_pipe_free_count {6}}
    {output 1085 mshr_pipe_free_index {2}}
    {output 1100 mshr_pipe_free_index {1}}
    {output 1115 mshr_pipe_free_index {0}}
    {output 1195 mshr_pipe_free_index {3}}
    {output 1200 mshr_pipe_free_index {5}}
    {output 1230 mshr_pipe_free_index {4}}
    {output 1475 mshr_pipe_join_ok_p3 {}}
    {output 405 mshr_pipe_lookup_p1 {2 4 9 22}}
    {output 410 mshr_pipe_lookup_p1 {0-1 3 5-6 8 11-12 14}}
    {output 415 mshr_pipe_lookup_p1 {7 10 13 15}}
    {output 445 mshr_pipe_lookup_p1 {20}}
    {output 475 mshr_pipe_lookup_p1 {21}}
    {output 500 mshr_pipe_lookup_p1 {19}}
    {output 575 mshr_pipe_lookup_p1 {18}}
    {output 600 mshr_pipe_lookup_p1 {17}}
    {output 635 mshr_pipe_lookup_p1 {16}}
    {output 965 mshr_rsp_fill_push {0-532}}
    {output 1025 mshr_rsp_fill_push {533}}
    {output 1065 mshr_rsp_fill_push_valid {}}
    {input 720 pipe_mshr_check_p2 {45}}
    {input 740 pipe_mshr_check_p2 {43}}
    {input 765 pipe_mshr_check_p2 {48}}
    {input 810 pipe_mshr_check_p2 {44}}
    {input 815 pipe_mshr_check_p2 {46}}
    {input 865 pipe_mshr_check_p2 {47}}
    {input 910 pipe_mshr_check_p2 {27}}
    {input 920 pipe_mshr_check_p2 {17 40}}
    {input 925 pipe_mshr_check_p2 {3 5 7 14 20 38}}
    {input 930 pipe_mshr_check_p2 {8 19 21 29 31 37 39}}
    {input 935 pipe_mshr_check_p2 {9}}
    {input 940 pipe_mshr_check_p2 {23 35}}
    {input 945 pipe_mshr_check_p2 {25-26}}
    {input 950 pipe_mshr_check_p2 {6 22 41}}
    {input 960 pipe_mshr_check_p2 {2 10-13 15-16 18 28 30 32-34 36 42}}
    {input 975 pipe_mshr_check_p2 {0}}
    {input 980 pipe_mshr_check_p2 {4}}
    {input 985 pipe_mshr_check_p2 {1 24}}
    {input 1075 pipe_mshr_check_p2 {50}}
    {input 1385 pipe_mshr_check_p2 {49}}
    {input 920 pipe_mshr_cmd_p3 {17}}
    {input 950 pipe_mshr_cmd_p3 {49 53 65 69 71}}
    {input 955 pipe_mshr_cmd_p3 {40-44 48 51-52 54-55 58-59 61-63 70 72}}
    {input 960 pipe_mshr_cmd_p3 {33 35 39 47 67-68}}
    {input 965 pipe_mshr_cmd_p3 {31-32 34 36-38 45-46 50 56-57 60 64 66}}
    {input 990 pipe_mshr_cmd_p3 {30}}
    {input 1010 pipe_mshr_cmd_p3 {23 28}}
    {input 1020 pipe_mshr_cmd_p3 {24-27 29}}
    {input 1030 pipe_mshr_cmd_p3 {0-4}}
    {input 1035 pipe_mshr_cmd_p3 {5-16}}
    {input 1245 pipe_mshr_cmd_p3 {79}}
    {input 1250 pipe_mshr_cmd_p3 {80}}
    {input 1260 pipe_mshr_cmd_p3 {74}}
    {input 1265 pipe_mshr_cmd_p3 {73}}
    {input 1270 pipe_mshr_cmd_p3 {77-78}}
    {input 1290 pipe_mshr_cmd_p3 {18}}
    {input 1300 pipe_mshr_cmd_p3 {76}}
    {input 1305 pipe_mshr_cmd_p3 {75}}
    {input 1320 pipe_mshr_cmd_p3 {21-22}}
    {input 1325 pipe_mshr_cmd_p3 {19}}
    {input 1330 pipe_mshr_cmd_p3 {20}}
    {input 410 pipe_mshr_lookup_p1 {4}}
    {input 420 pipe_mshr_lookup_p1 {1 3 5 7}}
    {input 425 pipe_mshr_lookup_p1 {0}}
    {input 430 pipe_mshr_lookup_p1 {51}}
    {input 435 pipe_mshr_lookup_p1 {2 6 50 52-53}}
    {input 465 pipe_mshr_lookup_p1 {54}}
    {input 470 pipe_mshr_lookup_p1 {9}}
    {input 475 pipe_mshr_lookup_p1 {8}}
    {input 505 pipe_mshr_lookup_p1 {15 17 20 23 25-26 30 43 46 48}}
    {input 510 pipe_mshr_lookup_p1 {11-13 19 21 24 28-29 42 45 47}}
    {input 515 pipe_mshr_lookup_p1 {10 18 22 27 31-32 36 38-39 44 49}}
    {input 520 pipe_mshr_lookup_p1 {16 37}}
    {input 525 pipe_mshr_lookup_p1 {14 34 41}}
    {input 530 pipe_mshr_lookup_p1 {33 35 40}}
    {input 705 pipe_mshr_lookup_p1 {55}}
    {input 1040 rsp_mshr_fill_freed {}}
  }
  sfl_partition_ctrl {
    {input 405 cfg {3}}
    {input 440 cfg {4}}
    {input 460 cfg {5}}
    {input 475 cfg {6}}
    {input 485 cfg {7}}
    {input 500 cfg {2}}
    {input 505 cfg {1}}
    {input 595 cfg {14}}
    {input 600 cfg {8 10 12 16 18 20 22 24 26 28 30 32 34 36 38}}
    {input 615 cfg {9 11 13 15 17 19 21 23 25 27 29 31 33 35 37 39}}
    {input 645 cfg {74}}
    {input 650 cfg {72-73}}
    {input 655 cfg {0}}
    {input 660 cfg {136}}
    {input 665 cfg {120-121 184 200 251 255}}
    {input 670 cfg {248 253}}
    {input 680 cfg {104 122 143 216 254 283}}
    {input 685 cfg {76 250}}
    {input 690 cfg {40 75 137 185 201 210}}
    {input 695 cfg {77 129 138 140 249 256}}
    {input 700 cfg {141 145 186 202 217 224-225 280 282 285 444-445}}
    {input 705 cfg {105 123-125 142 144 211 220 265 281 288 333 348 376 536-537}}
    {input 710 cfg {61 106 188 209 218 252 264 334 538}}
    {input 715 cfg {41 56 79 128 146 156 205 232 266 329 440 488 504-505 509}}
    {input 720 cfg {57 78 80-81 108-109 127 130 132 139 155 168 170 190-191 233 236 296-297 328 415 441 544-546}}
    {input 725 cfg {131 133 158 187 192-193 219 221 226-227 234 284 298 330 408 442 506 520-521}}
    {input 730 cfg {111-112 126 159-161 196 212 222 270 272-273 286-287 289 344 377 409 446}}
    {input 735 cfg {42 59 62-64 88 91 107 134 152 157 172-173 194 206-207 213 223 271 345 361 378 410 416 447 510 522 524 539 541-542}}
    {input 740 cfg {89 92 110 147-148 153-154 169 174 176 204 240-241 257 290 300 346 360 384 395-396 412 424-425 448-449 456 569 601 633 665}}
    {input 745 cfg {43 51 58 60 90 93 189 195 237 267 299 301 305-306 319 332 349 399-400 457 459 472-473 476 483 489 553 585 617 649 697 729 761 793}}
    {input 750 cfg {68 175 179 203 235 238-239 268-269 304 307 312 335-336 350 362 365-366 380 417-418 426-427 443 474 484 490 492 511 543 579 607 611 639 671 681 703 707 713 735 739 745 767 771 777 803}}
    {input 755 cfg {66 177 292 313-315 320 352-353 367 397-398 401-402 432-433 458 493-495 507 559 563 575 591 595 623 627 643 655 659 675 687 691 719 723 751 755 783 787 799}}
    {input 760 cfg {47-48 52 54 65 94-95 135 214 291 302 318 331 363 379 385 392-394 411 430 462-463 480 525 540 769 801}}
    {input 765 cfg {45 49 53 82 171 208 259 303 364 382-383 431 434 464-465 482 512 526 530-531 570 602 618 634 650 666 698 730 753 762 785 794}}
    {input 770 cfg {46 50 69 83 113 180 258 261 274-275 294 324 369 381 413 460-461 485 496 508 513 515 527-529 532 547 554 586 641 682 714 746 763 766 778 782 795 798}}
    {input 775 cfg {44 181 197 293 316-317 322 347 351 354-355 414 428 435 477 479 572 577 604 609 625 636 638 668 700 705 732 737 747 750 764 779 796}}
    {input 780 cfg {67 163 228 245 323 372 429 478 481 514 523 556 561 588 593 620 622 635 652 657 684 689 716 721 748 760 780 792}}
    {input 785 cfg {96 114-115 321 370 475 491 497-498 571 603 619 654 673 699 731 744 768 776 800}}
    {input 790 cfg {178 260 368 371 466-467 499 533 555 574 580 587 606 612 632 644 651 670 676 683 702 715 734 752 784}}
    {input 795 cfg {84 97-98 116-117 162 276-277 436 558 564 583 590 596 615-616 628 640 647 660 667 679 686 692 708 711 718 740 743 770 772 775 802 804 807}}
    {input 800 cfg {85-86 262 437 516-517 567-568 576 599-600 608 624 631 642 648 663 695 704 724 727 736 754 756 759 786 788 791}}
    {input 805 cfg {149 230 295 325-326 337-338 389 552 560 584 592 626 656 664 688 696 720 728 765 773 797 805}}
    {input 810 cfg {55 198 244 373 386 450-451 562 573 578 581 594 605 610 613 645 658 672 680 701 706 709 712 733 738 741 749 757 781 789}}
    {input 815 cfg {99 387-388 419-420 548 557 565 582 589 597 614 629 637 646 661 674 678 685 690 693 710 717 722 725 742 774 806}}
    {input 820 cfg {71 166-167 403-404 421 566 598 621 630 662 677 694 726 758 790}}
    {input 825 cfg {242 468 653}}
    {input 830 cfg {100-101 103 229 243 308 339 356 454 669}}
    {input 835 cfg {182 231 246 390 453 549-550}}
    {input 840 cfg {165 263}}
    {input 845 cfg {70 87 102 278-279 452}}
    {input 850 cfg {150 164 215 405 487}}
    {input 855 cfg {118 151 391 486}}
    {input 860 cfg {119 309 374}}
    {input 865 cfg {183 199 469 500}}
    {input 870 cfg {310 422 438 551}}
    {input 875 cfg {407 439}}
    {input 880 cfg {247 327}}
    {input 885 cfg {340 375 406 455}}
    {input 890 cfg {341 357 470-471 501 534}}
    {input 895 cfg {311 423 518-519}}
    {input 900 cfg {359 502 535}}
    {input 905 cfg {342 503}}
    {input 925 cfg {358}}
    {input 940 cfg {343}}
    {output 1220 part_flags {94 126}}
    {output 1230 part_flags {19 40}}
    {output 1235 part_flags {16 27 31-32 55-56 82 90 98 102 106 114 122 130 138}}
    {output 1240 part_flags {24 35 51 67 86 110 118 134 142}}
    {output 1245 part_flags {17-18 23 26 29 42-43 53 59 65 75 83 91 99 107 115 123 131 139 145 149 155 157 161 163 169 171 173 181 185 187 195 197 201 203}}
    {output 1250 part_flags {22 25 30 33-34 38 48 72 87 95 103 111 119 127 135 143-144 146-147 152-154 160 162 165 168 170 177-180 184 200 202}}
    {output 1255 part_flags {28 36 44 46-47 60 68-69 71 79 176 186 192}}
    {output 1260 part_flags {20 39 41 54 63-64 76 148 166 172 174 193 196}}
    {output 1265 part_flags {45 49 52 57 61 73-74 80 84 88 92 96 104 108 151 158-159 175 190-191 194 205 207}}
    {output 1270 part_flags {21 37 50 66 70 77 81 85 89 93 97 100-101 105 109 112 116 120-121 124-125 128-129 132-133 136-137 140-141 150 156 164 167 183 188 199 204}}
    {output 1275 part_flags {62 78 113 117 182 206}}
    {output 1280 part_flags {189 198}}
    {output 1290 part_flags {58}}
    {output 1525 part_flags {4}}
    {output 1535 part_flags {6}}
    {output 1540 part_flags {7}}
    {output 1545 part_flags {0-3 5 8-15}}
    {output 1040 part_regs_misses {220 348 476}}
    {output 1045 part_regs_misses {17 92 145 209}}
    {output 1050 part_regs_misses {13 49 87 113 177 205 215 269 329 333 337 343 393 397 457 461 465 471}}
    {output 1055 part_regs_misses {9 41 45 73 81 93 105 109 124 137 141 169 173 201 221 233 252 265 297 349 361 365 380 425 429 477 508}}
    {output 1060 part_regs_misses {0 28 64 76-77 79 86 128 156 204 214 241 284 301 332 342 412 460 470 489}}
    {output 1065 part_regs_misses {5 24 32 68 82-83 119 133 152 160 192 196-197 213 216 224 237 247 261 280 324-325 338 341 344 369 375 389 407-408 452-453 463 466-467 469 472 493 497 504 509}}
    {output 1070 part_regs_misses {3 7 11 23 37 65 69 71 75 80 85 88 96 101 120 125 131 135 139 151 165 184 195 199 203 207-208 210-211 229 253 263 267 273 279 287 293 327 331 335-336 339 351 357 376 381 391 395 401 415 421 440 455 459 464 479 485 491 503}}
    {output 1075 part_regs_misses {29-31 35 39 56 60 63 67 94-95 99 103 107-108 118 127 157-159 163 167 171 188 191 193 222-223 227 231 235-236 239 246 248 255 276 285-286 295 299 312 316 318-319 321 340 350 359 363-364 374 382-383 404 413-414 423 427 444 446-447 449 468 478 487-488 492 495 501 511}}
    {output 1080 part_regs_misses {12 22 25 43 62 66 72 78 100 117 121 126 140 150 153 190 194 206 217 228 242-243 254 264 268 278 281 311 320 322 328 334 345 356 370 372-373 377 392 396 406 409 436 439 441 448 450 456 462 473 484 498 500 502 505 510}}
    {output 1085 part_regs_misses {4 8 15 18-19 21 40 57 89-90 104 111-112 114-115 132 136 143 146-147 149 168 183 185 200 218 225 232 240 245 260 271 274-275 277 296 308 317 323 346 360 367-368 371 388 399 402-403 405 424 433 451 474 496}}
    {output 1090 part_regs_misses {1 16 55 74 97 129 144 189 219 249 272 300 305 313 347 353 400 445 475 481 499}}
    {output 1095 part_regs_misses {42 44 48 53-54 61 98 110 172 182 202 212 226 234 238 257 266 298 303 310 330 352 354 366 384-385 394 428 438 454 458 480 482 494}}
    {output 1100 part_regs_misses {2 10 14 36 70 84 91 106 122 130 138 142 164 170 175 178-179 181 198 250 256 258 270 292 304 306-307 309 326 355 362 378 386 398 420 426 431 434-435 437 483}}
    {output 1105 part_regs_misses {26 33 47 50 123 154 161 176 259 282-283 289 379 387 410-411 432 490 506}}
    {output 1110 part_regs_misses {27 51 116 155 288 416-417 507}}
    {output 1115 part_regs_misses {6 20 34 102 134 148 162 174 230 244 251 262 290 302 358 390 418 430}}
    {output 1120 part_regs_misses {46 186 291 314 419 442-443 486}}
    {output 1125 part_regs_misses {58-59 187}}
    {output 1130 part_regs_misses {38 166 180 294 315 422}}
    {output 1135 part_regs_misses {52}}
    {output 1010 part_regs_occupancy {37}}
    {output 1015 part_regs_occupancy {41 85 134 149 213 245}}
    {output 1020 part_regs_occupancy {8 104 136 165 168}}
    {output 1025 part_regs_occupancy {21 36 39 52 69 166 176 184-185 229 246}}
    {output 1030 part_regs_occupancy {5 9 13 22 40 51 53 70 77 101 103 105 117 126 141 160 181-182 192 205 232 249}}
    {output 1035 part_regs_occupancy {32 44-45 68 80 88 93 97 100 116 118 120 125 152 164 189 197 200 216 230 248 252}}
    {output 1040 part_regs_occupancy {6 20 33 38 61 67 96 108 112 122 131 150 157 167 169 175 196 214 221 224-225 228 231 236 243-244 253}}
    {output 1045 part_regs_occupancy {19 54 57 64 71-73 76 98 102 115 133 137 162 172-174 195 198 206 211 215 226 247 254}}
    {output 1050 part_regs_occupancy {3 7 10 35 42-43 47 58 75 89-90 99 111 128 135 142 161 177 186 188 201-202 233 237 239}}
    {output 1055 part_regs_occupancy {0 24 26 29 46 48 55-56 60 62 78 86 106 109 119 121 151 156 178 183 187 218 222 242 250}}
    {output 1060 part_regs_occupancy {4 25 74 84 107 129 132 138 143 154 158 199 219 238}}
    {output 1065 part_regs_occupancy {12 14-15 23 30 34 59 63 82 87 94 113 127 147-148 153 170 179-180 191 203 220 235 241 255}}
    {output 1070 part_regs_occupancy {1-2 49-50 65-66 79 110 123-124 140 144 163 171 193 204 208 217 227 234 240 251}}
    {output 1075 part_regs_occupancy {28 81 83 146 190 194 209-210}}
    {output 1080 part_regs_occupancy {16 18 91 114 130 207 212}}
    {output 1085 part_regs_occupancy {11 17 31 95 139 145 159 223}}
    {output 1090 part_regs_occupancy {27 92}}
    {output 1100 part_regs_occupancy {155}}
    {output 1020 part_regs_selectors {109}}
    {output 1025 part_regs_selectors {9 29 39 49 69 89 119 129 149}}
    {output 1030 part_regs_selectors {19 59 79 99 139 159}}
    {output 1050 part_regs_selectors {1 21 102 140}}
    {output 1055 part_regs_selectors {20 25 30-31 60-61 65 71 100 145}}
    {output 1060 part_regs_selectors {41 62 85 101 105 142}}
    {output 1065 part_regs_selectors {6 11 22 46 51 64 72 86 116 126 146}}
    {output 1070 part_regs_selectors {16 26 32 36 56 66 75-76 96 106 108 115 122 133 136 148 156}}
    {output 1075 part_regs_selectors {3 5 13 23-24 28 35 43 45 53 63 68 70 73 83 103-104 110 112-113 123 125 141 143-144 150-153 155}}
    {output 1080 part_regs_selectors {2 33 40 42 74 80 82 84 93 111 114 120}}
    {output 1085 part_regs_selectors {4 12 81 118 121 132 158}}
    {output 1090 part_regs_selectors {0 15 34 38 48 50 55 78 88 95 124 128 135 154}}
    {output 1095 part_regs_selectors {8 44 52 90 92 130 147}}
    {output 1100 part_regs_selectors {10 14 27 67 107 131 134}}
    {output 1105 part_regs_selectors {18 58 98 138}}
    {output 1110 part_regs_selectors {54 77 87 91 94 117 127}}
    {output 1115 part_regs_selectors {7 37 157}}
    {output 1120 part_regs_selectors {47}}
    {output 1125 part_regs_selectors {97 137}}
    {output 1135 part_regs_selectors {17 57}}
    {input 670 pipe_part_update_p3 {37-39}}
    {input 675 pipe_part_update_p3 {40}}
    {input 680 pipe_part_update_p3 {47-50}}
    {input 975 pipe_part_update_p3 {33-34}}
    {input 990 pipe_part_update_p3 {32 35}}
    {input 1015 pipe_part_update_p3 {42 44-45}}
    {input 1020 pipe_part_update_p3 {43}}
    {input 1030 pipe_part_update_p3 {41}}
    {input 1050 pipe_part_update_p3 {46}}
    {input 1070 pipe_part_update_p3 {51}}
    {input 1165 pipe_part_update_p3 {36}}
    {input 1220 pipe_part_update_p3 {16}}
    {input 1245 pipe_part_update_p3 {18 21 24}}
    {input 1255 pipe_part_update_p3 {26 31}}
    {input 1265 pipe_part_update_p3 {19 30}}
    {input 1275 pipe_part_update_p3 {25}}
    {input 1285 pipe_part_update_p3 {17 27}}
    {input 1290 pipe_part_update_p3 {23 28-29}}
    {input 1300 pipe_part_update_p3 {20 22}}
    {input 1310 pipe_part_update_p3 {15}}
    {input 1325 pipe_part_update_p3 {10}}
    {input 1340 pipe_part_update_p3 {3}}
    {input 1345 pipe_part_update_p3 {13}}
    {input 1350 pipe_part_update_p3 {4}}
    {input 1355 pipe_part_update_p3 {11}}
    {input 1360 pipe_part_update_p3 {2}}
    {input 1365 pipe_part_update_p3 {7 14}}
    {input 1370 pipe_part_update_p3 {12}}
    {input 1375 pipe_part_update_p3 {0 6 8}}
    {input 1385 pipe_part_update_p3 {1 5}}
    {input 1395 pipe_part_update_p3 {9}}
  }
  sfl_predictor {
    {input 435 cfg_live {69-70}}
    {input 480 cfg_live {66}}
    {input 505 cfg_live {68}}
    {input 515 cfg_live {65}}
    {input 520 cfg_live {64}}
    {input 540 cfg_live {67}}
    {input 875 cfg_live {33 48-49 51}}
    {input 880 cfg_live {32 38 40-41 43 57-59}}
    {input 885 cfg_live {16 19 35 46 50 56}}
    {input 890 cfg_live {0-1 3 6 8-9 11 18 24-27}}
    {input 895 cfg_live {14 17}}
    {input 905 cfg_live {34 52-53}}
    {input 910 cfg_live {36-37 42 44-45 54-55 60-61 63}}
    {input 915 cfg_live {20-21 29 39 47 62}}
    {input 920 cfg_live {2 4-5 10 12-13 22-23 28 31}}
    {input 925 cfg_live {7 15 30}}
    {input 935 maint_pred_flush {2}}
    {input 965 maint_pred_flush {0-1}}
    {input 950 pipe_pred_lookup_p1 {4-6}}
    {input 960 pipe_pred_lookup_p1 {0-3}}
    {input 995 pipe_pred_lookup_p1 {7}}
    {input 1340 pipe_pred_lookup_p1 {10}}
    {input 1460 pipe_pred_lookup_p1 {8}}
    {input 1500 pipe_pred_lookup_p1 {9}}
    {output 925 pred_err_event {88}}
    {output 955 pred_err_event {32-39 41-42}}
    {output 960 pred_err_event {40}}
    {output 1015 pred_err_event {89}}
    {output 1020 pred_err_event {0-31 43-87}}
    {output 960 pred_init_done {}}
    {output 975 pred_maint_flush_done {}}
    {output 410 pred_pipe_row_p2 {0}}
    {output 415 pred_pipe_row_p2 {1-2}}
    {output 420 pred_pipe_row_p2 {7}}
    {output 425 pred_pipe_row_p2 {8-9}}
    {output 485 pred_pipe_row_p2 {3-6}}
    {output 490 pred_pipe_row_p2 {10-11}}
    {output 890 pred_pipe_row_p2 {12-13}}
    {output 1005 pred_sampler_train_ready {}}
    {output 1460 pred_srrip_force {}}
    {input 1350 regs_pred_force_clear {}}
    {input 1040 sampler_pred_train {18}}
    {input 1085 sampler_pred_train {7-12}}
    {input 1105 sampler_pred_train {13}}
    {input 1110 sampler_pred_train {17}}
    {input 1135 sampler_pred_train {14 16}}
    {input 1190 sampler_pred_train {0-6}}
    {input 1195 sampler_pred_train {15}}
  }
  sfl_regs {
    {input 915 err_regs_status {53 80}}
    {input 920 err_regs_status {109}}
    {input 925 err_regs_status {27 50 77 110 113-114}}
    {input 935 err_regs_status {7 23 106 112 116 128}}
    {input 940 err_regs_status {26 55 70 73 76 91 115 119 125}}
    {input 945 err_regs_status {3 9-10 69 81 129}}
    {input 950 err_regs_status {1 25 47 51 63 67 72 78}}
    {input 955 err_regs_status {0 11 45 54 64 68 74 82 89 105}}
    {input 960 err_regs_status {4 44 46 49 52 60-61 66 75 94 108}}
    {input 965 err_regs_status {8 36 58 84 87 92 98 103-104 121 127}}
    {input 970 err_regs_status {18-19 57 59 85-86 95 97 100 122-123}}
    {input 975 err_regs_status {12 14 28 32 38 62 83 96 130}}
    {input 980 err_regs_status {2 33 48 65 79 90 93 101 107 111 126 131}}
    {input 985 err_regs_status {6 16 20 22 29 34 71 88 117 124}}
    {input 990 err_regs_status {5 15 17 21 31 42 118}}
    {input 995 err_regs_status {13 30 56}}
    {input 1000 err_regs_status {37 120}}
    {input 1005 err_regs_status {24 40-41 43 99 102}}
    {input 1010 err_regs_status {35 39}}
    {input 385 maint_status {39}}
    {input 865 maint_status {33}}
    {input 890 maint_status {6-8 14-15}}
    {input 895 maint_status {9-12 16-17}}
    {input 900 maint_status {3-5 13}}
    {input 905 maint_status {2 20 32}}
    {input 910 maint_status {25-26}}
    {input 915 maint_status {31}}
    {input 920 maint_status {18 21}}
    {input 925 maint_status {24 30}}
    {input 930 maint_status {22}}
    {input 935 maint_status {19}}
    {input 940 maint_status {28 37}}
    {input 945 maint_status {27 38}}
    {input 950 maint_status {29 34 36}}
    {input 955 maint_status {1}}
    {input 960 maint_status {23 35}}
    {input 985 maint_status {0}}
    {input 1000 maint_status {40}}
    {input 845 part_regs_misses {52}}
    {input 850 part_regs_misses {38 166 180 294 315 422}}
    {input 855 part_regs_misses {58 187}}
    {input 860 part_regs_misses {46 59 186 291 314 419 442-443 486}}
    {input 865 part_regs_misses {6 20 34 134 148 162 174 244 262 302 390 430}}
    {input 870 part_regs_misses {27 51 102 116 155 230 251 288 290 358 416-418}}
    {input 875 part_regs_misses {26 47 50 123 154 176 259 282-283 379 387 410-411 432 506-507}}
    {input 880 part_regs_misses {2 14 33 36 84 106 122 130 142 161 164 170 175 178-179 250 270 289 292 304 306-307 309 355 362 378 398 420 426 431 434-435 483 490}}
    {input 885 part_regs_misses {10 42 44 48 61 70 91 98 110 138 172 181-182 198 202 212 226 234 238 256-258 266 298 303 326 330 352 354 366 384-386 394 428 437-438 454 458 480 482 494}}
    {input 890 part_regs_misses {16 53-55 74 97 144 189 219 249 272 300 305 310 313 347 353 400 445 481 499}}
    {input 895 part_regs_misses {1 4 15 18-19 40 57 89-90 104 112 129 132 143 146-147 168 218 225 232 260 271 274-275 296 308 317 323 346 360 368 388 399 402-403 424 451 474-475 496}}
    {input 900 part_regs_misses {8 12 21-22 25 43 62 66 72 78 100 111 114-115 117 121 126 136 140 149-150 153 183 185 190 194 200 206 217 228 240 242-243 245 254 264 268 277-278 311 320 322 328 334 356 367 370-373 377 392 396 405-406 433 436 439 441 448 450 456 462 484 498 500 502 505}}
    {input 905 part_regs_misses {29-30 35 39 60 63 94 99 103 107-108 118 127 157-158 163 167 171 188 191 193 222-223 227 231 236 239 246 248 255 276 281 285-286 295 316 318-319 321 340 345 350 363-364 374 382-383 404 409 413-414 423 427 444 446-447 449 468 473 478 488 492 495 501 510-511}}
    {input 910 part_regs_misses {3 7 11 31 37 56 65 67 71 75 88 95 101 120 125 131 135 139 159 165 184 195 199 203 208 229 235 263 267 287 293 299 312 327 331 336 351 357 359 381 391 395 415 421 455 459 464 479 485 487 491 503}}
    {input 915 part_regs_misses {5 23-24 32 68-69 80 82-83 85 96 119 133 151-152 160 192 196-197 207 210-211 213 216 224 237 253 261 273 279-280 324-325 335 338-339 341 344 369 375-376 389 401 407-408 440 452-453 463 466-467 469 472 504 509}}
    {input 920 part_regs_misses {0 28 64 76-77 79 86 128 156 204 214 247 284 301 332 342 412 460 470 489 493 497}}
    {input 925 part_regs_misses {41 45 81 105 109 124 137 169 173 221 233 241 252 297 349 361 380 425 429 477 508}}
    {input 930 part_regs_misses {9 13 49 73 87 93 113 141 177 201 205 215 265 269 329 333 337 343 365 393 397 457 461 465 471}}
    {input 935 part_regs_misses {17 145 209}}
    {input 940 part_regs_misses {92 220 348 476}}
    {input 880 part_regs_occupancy {155}}
    {input 890 part_regs_occupancy {27}}
    {input 895 part_regs_occupancy {11 17 31 92 139 145 159 223}}
    {input 900 part_regs_occupancy {16 91 95 114 130 207}}
    {input 905 part_regs_occupancy {18 28 81 83 146 190 194 209-210 212}}
    {input 910 part_regs_occupancy {1-2 50 65-66 79 110 123-124 140 144 163 204 208 227 234 251}}
    {input 915 part_regs_occupancy {12 14-15 23 30 34 49 59 63 82 87 94 113 127 147-148 153 170-171 179 191 193 203 217 220 235 240-241 255}}
    {input 920 part_regs_occupancy {4 25 74 84 132 143 154 158 180 199 219}}
    {input 925 part_regs_occupancy {0 24 26 46 48 55-56 60 78 106-107 121 129 138 156 178 183 222 238 242}}
    {input 930 part_regs_occupancy {3 7 10 29 35 43 47 58 62 75 86 89-90 99 109 111 119 128 135 142 151 161 177 186-187 201 218 233 237 239 250}}
    {input 935 part_regs_occupancy {19 42 54 57 71-73 76 98 102 115 133 137 162 172-174 188 195 198 202 206 211 215 226 247 254}}
    {input 940 part_regs_occupancy {6 20 33 61 64 67 96 108 112 131 157 167 169 175 196 214 221 224-225 228 231 236 243-244 253}}
    {input 945 part_regs_occupancy {32 38 44-45 68 80 88 93 97 100 120 122 125 150 152 164 189 197 216 230 248 252}}
    {input 950 part_regs_occupancy {5 9 13 22 40 51 53 77 101 103 105 116 118 126 141 160 181 192 200 205 232 249}}
    {input 955 part_regs_occupancy {21 36 39 52 69-70 117 166 182 184-185 229 246}}
    {input 960 part_regs_occupancy {8 104 165 176}}
    {input 965 part_regs_occupancy {41 85 134 136 149 168 245}}
    {input 970 part_regs_occupancy {37 213}}
    {input 850 part_regs_selectors {17 57}}
    {input 855 part_regs_selectors {97 137}}
    {input 865 part_regs_selectors {37 47}}
    {input 870 part_regs_selectors {7 77 87 91 94 127 157}}
    {input 875 part_regs_selectors {18 54 58 98 117 138}}
    {input 880 part_regs_selectors {10 14 27 67 131 134}}
    {input 885 part_regs_selectors {44 52 107 147}}
    {input 890 part_regs_selectors {0 8 15 34 38 48 50 55 88 90 92 95 124 128 130 135 154}}
    {input 895 part_regs_selectors {4 12 78 81 118 132 158}}
    {input 900 part_regs_selectors {2 42 74 84 111 114 121}}
    {input 905 part_regs_selectors {3 5 13 23-24 33 40 43 45 53 63 68 70 73 80 82-83 93 104 110 112-113 120 125 141 143-144 150-153}}
    {input 910 part_regs_selectors {16 26 28 32 35-36 56 75-76 103 108 115 122-123 133 136 148 155-156}}
    {input 915 part_regs_selectors {6 11 22 46 51 64 66 72 86 96 106 116 126 146}}
    {input 920 part_regs_selectors {41 62 85 101 142}}
    {input 925 part_regs_selectors {20 25 30-31 60 65 71 105 145}}
    {input 930 part_regs_selectors {1 21 61 100 102 140}}
    {input 950 part_regs_selectors {59 79 139 159}}
    {input 955 part_regs_selectors {9 19 39 49 69 89 99 119 129}}
    {input 960 part_regs_selectors {29 109 149}}
    {input 1170 pipe_regs_commit_ack {}}
    {input 520 pred_srrip_force {}}
    {output 1045 regs_cfg {343}}
    {output 1060 regs_cfg {358}}
    {output 1075 regs_cfg {342 503}}
    {output 1080 regs_cfg {359 502 535}}
    {output 1085 regs_cfg {311 519}}
    {output 1090 regs_cfg {341 357 423 470-471 518 534}}
    {output 1095 regs_cfg {340 375 406 455 501}}
    {output 1100 regs_cfg {247 327}}
    {output 1105 regs_cfg {407}}
    {output 1110 regs_cfg {310 422 438-439 551}}
    {output 1115 regs_cfg {469 500}}
    {output 1120 regs_cfg {119 183 199 309 374}}
    {output 1125 regs_cfg {118 151 391 486}}
    {output 1130 regs_cfg {150 215 487}}
    {output 1135 regs_cfg {87 102 164 278-279 405 452}}
    {output 1140 regs_cfg {70 165 263}}
    {output 1145 regs_cfg {182 231 390 453 550}}
    {output 1150 regs_cfg {100-101 103 229 243 246 308 339 356 454 549 669}}
    {output 1155 regs_cfg {242 468 653}}
    {output 1160 regs_cfg {166-167 403-404 566 598 621 694 726}}
    {output 1165 regs_cfg {71 388 419-421 548 557 565 582 589 597 614 630 637 646 662 674 677 685 693 710 717 725 742 758 774 790 806}}
    {output 1170 regs_cfg {99 198 244 373 386-387 451 562 573 581 594 605 613 629 645 658 661 672 678 690 701 709 722 733 741 749 757 781 789}}
    {output 1175 regs_cfg {55 149 230 295 325-326 337-338 450 552 560 578 584 592 610 626 656 680 688 696 706 712 720 738 765 773 797 805}}
    {output 1180 regs_cfg {86 262 389 516-517 567-568 576 600 608 624 631 642 663-664 695 704 727-728 736 754 756 759 786 788 791}}
    {output 1185 regs_cfg {84-85 97-98 116-117 162 276-277 436-437 564 583 596 599 615 628 640 647-648 660 679 686 692 711 718 724 743 770 772 775 802 804 807}}
    {output 1190 regs_cfg {178 260 368 466-467 533 555 558 574 580 587 590 606 612 616 644 667 670 676 683 702 708 715 734 740 752 784}}
    {output 1195 regs_cfg {96 115 321 370-371 475 491 497-499 571 603 632 651 654 699 731 744 768 776 800}}
    {output 1200 regs_cfg {67 114 163 228 245 372 429 481 514 523 556 561 588 593 619-620 622 652 673 684 689 716 721 748 760 780 792}}
    {output 1205 regs_cfg {44 181 293 317 322-323 354-355 414 428 435 477-479 572 577 604 609 635-636 638 657 668 700 705 732 737 747 764 779 796}}
    {output 1210 regs_cfg {46 50 113 180 197 258 261 274-275 294 316 324 347 351 369 381 460-461 485 496 515 527-529 532 547 625 641 682 714 746 750 763 778 782 795}}
    {output 1215 regs_cfg {53 69 83 171 208 259 303 364 382-383 413 431 434 464-465 508 512-513 531 554 570 586 602 618 650 698 730 753 762 766 785 794 798}}
    {output 1220 regs_cfg {45 47-49 52 54 65 82 94 135 214 291 302 318 331 363 385 392-394 411 430 462-463 480 482 525-526 530 634 666 769 801}}
    {output 1225 regs_cfg {66 95 177 292 314-315 320 352-353 367 379 401 432 494-495 507 540 559 563 591 595 623 627 655 659 687 691 719 723 751 755 783 787}}
    {output 1230 regs_cfg {68 175 179 203 235 239 268-269 304 312-313 335-336 350 362 366 397-398 402 417-418 426-427 433 443 458 474 490 493 511 543 575 579 607 611 639 643 671 675 703 707 735 739 767 771 777 799 803}}
    {output 1235 regs_cfg {43 51 58 60 90 93 189 195 237-238 299 305-307 319 332 349 365 380 399-400 459 476 483-484 489 492 553 585 617 649 681 697 713 729 745 761 793}}
    {output 1240 regs_cfg {89 92 110 147-148 154 169 174 176 204 257 267 290 300-301 346 360 384 395-396 424-425 448-449 456-457 472-473 569 601 633 665}}
    {output 1245 regs_cfg {42 59 62-64 88 91 107 152-153 157 172-173 194 207 213 223 240-241 361 378 410 412 416 510 524 541-542}}
    {output 1250 regs_cfg {111 126 134 159 196 206 212 222 270-273 289 344-345 377 409 446-447 522 539}}
    {output 1255 regs_cfg {112 131 133 158 160-161 187 192-193 219 221 234 284 286-287 298 330 408 442 506 520-521}}
    {output 1260 regs_cfg {57 78 80-81 108-109 127 130 132 168 170 190-191 226-227 233 236 297 328 544 546}}
    {output 1265 regs_cfg {41 56 79 128 139 155 232 266 296 329 415 440-441 488 504-505 509 545}}
    {output 1270 regs_cfg {61 106 146 156 188 205 209 218 252 264 334 538}}
    {output 1275 regs_cfg {105 125 142 144 211 220 265 281 288 333 348 536-537}}
    {output 1280 regs_cfg {123-124 141 145 186 202 217 224-225 280 282 285 376 444-445}}
    {output 1285 regs_cfg {77 129 138 140}}
    {output 1290 regs_cfg {40 185 201 249 256}}
    {output 1295 regs_cfg {75 137 210 250}}
    {output 1300 regs_cfg {76 104 122 143 254 283}}
    {output 1305 regs_cfg {216}}
    {output 1310 regs_cfg {248}}
    {output 1315 regs_cfg {120-121 184 200 253 255}}
    {output 1320 regs_cfg {136 251}}
    {output 1325 regs_cfg {0}}
    {output 1330 regs_cfg {72-73}}
    {output 1335 regs_cfg {74}}
    {output 1365 regs_cfg {9 11 13 15 17 19 21 23 25 27 29 31 33 35 37 39}}
    {output 1380 regs_cfg {8 12 16 20 24 28 32 34 36}}
    {output 1385 regs_cfg {10 14 18 22 26 30 38}}
    {output 1475 regs_cfg {1}}
    {output 1480 regs_cfg {2}}
    {output 1495 regs_cfg {7}}
    {output 1505 regs_cfg {6}}
    {output 1525 regs_cfg {5}}
    {output 1540 regs_cfg {4}}
    {output 1575 regs_cfg {3}}
    {output 1055 regs_cfg_live {15}}
    {output 1060 regs_cfg_live {4-5 7 10 12-13 22-23 28 30-31}}
    {output 1065 regs_cfg_live {2 20-21 29 47 62}}
    {output 1070 regs_cfg_live {36 39 42 44-45 54-55 60-61 63}}
    {output 1075 regs_cfg_live {34 37 52-53}}
    {output 1090 regs_cfg_live {0 3 6 8-9 11 14 17 25-27}}
    {output 1095 regs_cfg_live {1 16 18-19 24 35}}
    {output 1100 regs_cfg_live {38 40-41 43 46 50 56-58}}
    {output 1105 regs_cfg_live {32-33 48-49 51 59}}
    {output 1445 regs_cfg_live {67}}
    {output 1460 regs_cfg_live {64}}
    {output 1465 regs_cfg_live {65}}
    {output 1480 regs_cfg_live {68}}
    {output 1505 regs_cfg_live {66}}
    {output 1545 regs_cfg_live {69-70}}
    {output 790 regs_err_ctrl {20}}
    {output 810 regs_err_ctrl {21}}
    {output 815 regs_err_ctrl {16}}
    {output 820 regs_err_ctrl {23}}
    {output 825 regs_err_ctrl {18 24 26-28}}
    {output 830 regs_err_ctrl {22 25 29}}
    {output 850 regs_err_ctrl {30}}
    {output 860 regs_err_ctrl {19}}
    {output 990 regs_err_ctrl {0}}
    {output 995 regs_err_ctrl {14}}
    {output 1015 regs_err_ctrl {15}}
    {output 1105 regs_err_ctrl {3}}
    {output 1150 regs_err_ctrl {1 4 9-11}}
    {output 1160 regs_err_ctrl {6-7 12}}
    {output 1170 regs_err_ctrl {5 8}}
    {output 1190 regs_err_ctrl {2 13}}
    {output 1205 regs_err_ctrl {17}}
    {output 595 regs_maint_cmd {1}}
    {output 605 regs_maint_cmd {2-3}}
    {output 620 regs_maint_cmd {0}}
    {output 810 regs_maint_cmd {64}}
    {output 930 regs_maint_cmd {61}}
    {output 935 regs_maint_cmd {60 62}}
    {output 955 regs_maint_cmd {23 40-41}}
    {output 960 regs_maint_cmd {31 46 48-49 58-59 63}}
    {output 965 regs_maint_cmd {18-22 24-30 32-39 42-45 47 50-57}}
    {output 970 regs_maint_cmd {13}}
    {output 975 regs_maint_cmd {4-5 11 14-17}}
    {output 980 regs_maint_cmd {10 12}}
    {output 1135 regs_maint_cmd {8-9}}
    {output 1185 regs_maint_cmd {6}}
    {output 1195 regs_maint_cmd {7}}
    {output 1530 regs_pipe_commit_req {}}
    {output 630 regs_pred_force_clear {}}
    {input 950 sampler_regs_drops {14}}
    {input 955 sampler_regs_drops {7}}
    {input 960 sampler_regs_drops {9 20}}
    {input 965 sampler_regs_drops {10}}
    {input 975 sampler_regs_drops {15}}
    {input 980 sampler_regs_drops {5 11 19}}
    {input 985 sampler_regs_drops {4 16-17}}
    {input 990 sampler_regs_drops {6 8}}
    {input 995 sampler_regs_drops {1-2 25 27}}
    {input 1000 sampler_regs_drops {24 26}}
    {input 1005 sampler_regs_drops {3 12}}
    {input 1010 sampler_regs_drops {0}}
    {input 1015 sampler_regs_drops {21}}
    {input 1020 sampler_regs_drops {18 28 30-31}}
    {input 1025 sampler_regs_drops {13 23}}
    {input 1035 sampler_regs_drops {22}}
    {input 1040 sampler_regs_drops {29}}
  }
  sfl_sampler {
    {input 750 maint_sampler_rotate {}}
    {input 1040 pipe_sampler_access_p3 {4-6 9-34}}
    {input 1050 pipe_sampler_access_p3 {0-3 7}}
    {input 1060 pipe_sampler_access_p3 {35-44}}
    {input 1080 pipe_sampler_access_p3 {8 52}}
    {input 1100 pipe_sampler_access_p3 {45 50}}
    {input 1110 pipe_sampler_access_p3 {46-49 51}}
    {input 1620 pipe_sampler_access_p3 {53}}
    {input 980 pred_sampler_train_ready {}}
    {output 965 sampler_init_done {}}
    {output 785 sampler_pred_train {15}}
    {output 790 sampler_pred_train {0-6}}
    {output 845 sampler_pred_train {14 16}}
    {output 875 sampler_pred_train {13 17}}
    {output 900 sampler_pred_train {7-12}}
    {output 940 sampler_pred_train {18}}
    {output 945 sampler_regs_drops {29}}
    {output 950 sampler_regs_drops {22}}
    {output 955 sampler_regs_drops {13 23}}
    {output 960 sampler_regs_drops {28 30}}
    {output 965 sampler_regs_drops {18 31}}
    {output 970 sampler_regs_drops {0 21}}
    {output 975 sampler_regs_drops {3 12}}
    {output 980 sampler_regs_drops {24 26}}
    {output 985 sampler_regs_drops {2 25}}
    {output 990 sampler_regs_drops {1 6 8 27}}
    {output 995 sampler_regs_drops {4 16-17}}
    {output 1000 sampler_regs_drops {5 11 19}}
    {output 1005 sampler_regs_drops {15}}
    {output 1015 sampler_regs_drops {10}}
    {output 1020 sampler_regs_drops {9 20}}
    {output 1025 sampler_regs_drops {7}}
    {output 1030 sampler_regs_drops {14}}
  }
  sfl_stash_rsp {
    {input 405 cfg {3}}
    {input 440 cfg {4}}
    {input 460 cfg {5}}
    {input 475 cfg {6}}
    {input 485 cfg {7}}
    {input 500 cfg {2}}
    {input 505 cfg {1}}
    {input 595 cfg {14}}
    {input 600 cfg {8 10 12 16 18 20 22 24 26 28 30 32 34 36 38}}
    {input 615 cfg {9 11 13 15 17 19 21 23 25 27 29 31 33 35 37 39}}
    {input 645 cfg {74}}
    {input 650 cfg {72-73}}
    {input 655 cfg {0}}
    {input 660 cfg {136}}
    {input 665 cfg {120-121 184 200 251 255}}
    {input 670 cfg {248 253}}
    {input 680 cfg {104 122 143 216 254 283}}
    {input 685 cfg {76 250}}
    {input 690 cfg {40 75 137 185 201 210}}
    {input 695 cfg {77 129 138 140 249 256}}
    {input 700 cfg {141 145 186 202 217 224-225 280 282 285 444-445}}
    {input 705 cfg {105 123-125 142 144 211 220 265 281 288 333 348 376 536-537}}
    {input 710 cfg {61 106 188 209 218 252 264 334 538}}
    {input 715 cfg {41 56 79 128 146 156 205 232 266 329 440 488 504-505 509}}
    {input 720 cfg {57 78 80-81 108-109 127 130 132 139 155 168 170 190-191 233 236 296-297 328 415 441 544-546}}
    {input 725 cfg {131 133 158 187 192-193 219 221 226-227 234 284 298 330 408 442 506 520-521}}
    {input 730 cfg {111-112 126 159-161 196 212 222 270 272-273 286-287 289 344 377 409 446}}
    {input 735 cfg {42 59 62-64 88 91 107 134 152 157 172-173 194 206-207 213 223 271 345 361 378 410 416 447 510 522 524 539 541-542}}
    {input 740 cfg {89 92 110 147-148 153-154 169 174 176 204 240-241 257 290 300 346 360 384 395-396 412 424-425 448-449 456 569 601 633 665}}
    {input 745 cfg {43 51 58 60 90 93 189 195 237 267 299 301 305-306 319 332 349 399-400 457 459 472-473 476 483 489 553 585 617 649 697 729 761 793}}
    {input 750 cfg {68 175 179 203 235 238-239 268-269 304 307 312 335-336 350 362 365-366 380 417-418 426-427 443 474 484 490 492 511 543 579 607 611 639 671 681 703 707 713 735 739 745 767 771 777 803}}
    {input 755 cfg {66 177 292 313-315 320 352-353 367 397-398 401-402 432-433 458 493-495 507 559 563 575 591 595 623 627 643 655 659 675 687 691 719 723 751 755 783 787 799}}
    {input 760 cfg {47-48 52 54 65 94-95 135 214 291 302 318 331 363 379 385 392-394 411 430 462-463 480 525 540 769 801}}
    {input 765 cfg {45 49 53 82 171 208 259 303 364 382-383 431 434 464-465 482 512 526 530-531 570 602 618 634 650 666 698 730 753 762 785 794}}
    {input 770 cfg {46 50 69 83 113 180 258 261 274-275 294 324 369 381 413 460-461 485 496 508 513 515 527-529 532 547 554 586 641 682 714 746 763 766 778 782 795 798}}
    {input 775 cfg {44 181 197 293 316-317 322 347 351 354-355 414 428 435 477 479 572 577 604 609 625 636 638 668 700 705 732 737 747 750 764 779 796}}
    {input 780 cfg {67 163 228 245 323 372 429 478 481 514 523 556 561 588 593 620 622 635 652 657 684 689 716 721 748 760 780 792}}
    {input 785 cfg {96 114-115 321 370 475 491 497-498 571 603 619 654 673 699 731 744 768 776 800}}
    {input 790 cfg {178 260 368 371 466-467 499 533 555 574 580 587 606 612 632 644 651 670 676 683 702 715 734 752 784}}
    {input 795 cfg {84 97-98 116-117 162 276-277 436 558 564 583 590 596 615-616 628 640 647 660 667 679 686 692 708 711 718 740 743 770 772 775 802 804 807}}
    {input 800 cfg {85-86 262 437 516-517 567-568 576 599-600 608 624 631 642 648 663 695 704 724 727 736 754 756 759 786 788 791}}
    {input 805 cfg {149 230 295 325-326 337-338 389 552 560 584 592 626 656 664 688 696 720 728 765 773 797 805}}
    {input 810 cfg {55 198 244 373 386 450-451 562 573 578 581 594 605 610 613 645 658 672 680 701 706 709 712 733 738 741 749 757 781 789}}
    {input 815 cfg {99 387-388 419-420 548 557 565 582 589 597 614 629 637 646 661 674 678 685 690 693 710 717 722 725 742 774 806}}
    {input 820 cfg {71 166-167 403-404 421 566 598 621 630 662 677 694 726 758 790}}
    {input 825 cfg {242 468 653}}
    {input 830 cfg {100-101 103 229 243 308 339 356 454 669}}
    {input 835 cfg {182 231 246 390 453 549-550}}
    {input 840 cfg {165 263}}
    {input 845 cfg {70 87 102 278-279 452}}
    {input 850 cfg {150 164 215 405 487}}
    {input 855 cfg {118 151 391 486}}
    {input 860 cfg {119 309 374}}
    {input 865 cfg {183 199 469 500}}
    {input 870 cfg {310 422 438 551}}
    {input 875 cfg {407 439}}
    {input 880 cfg {247 327}}
    {input 885 cfg {340 375 406 455}}
    {input 890 cfg {341 357 470-471 501 534}}
    {input 895 cfg {311 423 518-519}}
    {input 900 cfg {359 502 535}}
    {input 905 cfg {342 503}}
    {input 925 cfg {358}}
    {input 940 cfg {343}}
    {input 1030 data_rsp_push_p5 {520-532}}
    {input 1110 data_rsp_push_p5 {533}}
    {input 1495 data_rsp_push_p5 {258}}
    {input 1505 data_rsp_push_p5 {6 262}}
    {input 1515 data_rsp_push_p5 {514-515}}
    {input 1520 data_rsp_push_p5 {5 259 433 513 518}}
    {input 1525 data_rsp_push_p5 {257 261 399 414 445 516-517 519}}
    {input 1530 data_rsp_push_p5 {220 235 251 260 417 448}}
    {input 1535 data_rsp_push_p5 {7 250 403 434-436 453 455}}
    {input 1540 data_rsp_push_p5 {3 204-205 217 219 234 248 263 350 381 395 407 422 424 427 479-480 495}}
    {input 1545 data_rsp_push_p5 {2 335 371 374-375 412 418-419 440 442 449 464-465 494 510-511}}
    {input 1550 data_rsp_push_p5 {200 213 228 244-245 328 365 372 392 460 474 489 505 507}}
    {input 1555 data_rsp_push_p5 {203 212 214 229 232 237 240 253 337 339 354 383 385 398 404-405 420 428 439 450-451 458 470-473 485-487 501-504}}
    {input 1560 data_rsp_push_p5 {129 132 134 210-211 222 225-227 249 254 329 331 340-341 345 349 355-356 360 362 369-370 373 376-378 380 386-387 389 400-402 415-416 429-432 437 446-447 459 488}}
    {input 1565 data_rsp_push_p5 {130-131 133 201 206-208 215 221 230 236 238 396 454 457 463 478 493 497 509}}
    {input 1570 data_rsp_push_p5 {0 202 216 218 223 231 233 252 393-394 397 406 408-411 413 421 423 425-426 438 441 443-444 452 499}}
    {input 1575 data_rsp_push_p5 {79 90 108 124-125 135 209 224 239 242 246-247 255 321-326 367 384 466-467 481-482 496 498 512}}
    {input 1580 data_rsp_push_p5 {75 78 89 93-94 104 109 120 193-194 198 243 256 264-266 274-275 277-278 290-291 330 358 388 391 461-462 468 475-477 483 490-492 506 508}}
    {input 1585 data_rsp_push_p5 {4 146 161 195-197 241 332 336 338 343 346 351-353 361 366 368 379 382 456 469 484 500}}
    {input 1590 data_rsp_push_p5 {49 74 83 87-88 101 115 141-142 158-159 185-187 270 282-283 315-316 333-334 342 344 347-348 357 359 363-364 390}}
    {input 1595 data_rsp_push_p5 {57 80-81 95-96 110-111 113-114 116-119 126-127 162}}
    {input 1600 data_rsp_push_p5 {72 163 165 176 305 308-309}}
    {input 1605 data_rsp_push_p5 {50-52 77 91 105-106 121 137-138 166 177 181-182 271 306-307 310 320}}
    {input 1610 data_rsp_push_p5 {26 76 82 85 92 97 100 107 112 122-123 128 151-152 167 170 178-180 183 267 276 279-280 289 292-296 304 311 327}}
    {input 1615 data_rsp_push_p5 {41 140 144 147-148 150 156-157 174 188-189 192 268-269 286 288 299 301 314 317}}
    {input 1620 data_rsp_push_p5 {1 73 99 102-103 136 143 145 149 154-155 160 164 169 171-173 175 190-191 272-273 281 287 302-303 313 318-319}}
    {input 1625 data_rsp_push_p5 {14 20 28 98 139 153 168 184 199 284-285 297-298 300 312}}
    {input 1630 data_rsp_push_p5 {8 13 21 29 35-36 43-44 66-67}}
    {input 1635 data_rsp_push_p5 {59-60 84 86}}
    {input 1640 data_rsp_push_p5 {19 34 65}}
    {input 1645 data_rsp_push_p5 {12 61}}
    {input 1650 data_rsp_push_p5 {9 15-18 23 27 30-33 46-48 58 69}}
    {input 1655 data_rsp_push_p5 {38 42 45 62-64}}
    {input 1665 data_rsp_push_p5 {22 37 40 53-55 68 71}}
    {input 1675 data_rsp_push_p5 {11 25 56}}
    {input 1690 data_rsp_push_p5 {10 39 70}}
    {input 1695 data_rsp_push_p5 {24}}
    {input 945 data_rsp_push_valid_p5 {}}
    {input 955 mshr_rsp_fill_push {533}}
    {input 1015 mshr_rsp_fill_push {0-532}}
    {input 915 mshr_rsp_fill_push_valid {}}
    {input 1480 pipe_rsp_opcode_p0 {0-1}}
    {input 1485 pipe_rsp_opcode_p0 {2}}
    {input 1475 pipe_rsp_partition_p0 {0-3}}
    {input 1570 pipe_rsp_slot_release_p3 {}}
    {input 1325 pipe_rsp_slot_reserve_p0 {}}
    {input 995 pipe_stall {}}
    {output 940 rsp_err_event {87-88}}
    {output 960 rsp_err_event {85}}
    {output 1020 rsp_err_event {0-84 86}}
    {output 1045 rsp_err_event {89}}
    {output 1225 rsp_hit_slot_freed {}}
    {output 940 rsp_mshr_fill_freed {}}
    {output 1015 rsp_pipe_partition_p1 {3}}
    {output 1035 rsp_pipe_partition_p1 {2}}
    {output 1065 rsp_pipe_partition_p1 {1}}
    {output 1100 rsp_pipe_partition_p1 {0}}
    {output 1305 rsp_pipe_slot_available {}}
  }
  sfl_tag_pipe {
    {input 405 cfg {3}}
    {input 440 cfg {4}}
    {input 460 cfg {5}}
    {input 475 cfg {6}}
    {input 485 cfg {7}}
    {input 500 cfg {2}}
    {input 505 cfg {1}}
    {input 595 cfg {14}}
    {input 600 cfg {8 10 12 16 18 20 22 24 26 28 30 32 34 36 38}}
    {input 615 cfg {9 11 13 15 17 19 21 23 25 27 29 31 33 35 37 39}}
    {input 645 cfg {74}}
    {input 650 cfg {72-73}}
    {input 655 cfg {0}}
    {input 660 cfg {136}}
    {input 665 cfg {120-121 184 200 251 255}}
    {input 670 cfg {248 253}}
    {input 680 cfg {104 122 143 216 254 283}}
    {input 685 cfg {76 250}}
    {input 690 cfg {40 75 137 185 201 210}}
    {input 695 cfg {77 129 138 140 249 256}}
    {input 700 cfg {141 145 186 202 217 224-225 280 282 285 444-445}}
    {input 705 cfg {105 123-125 142 144 211 220 265 281 288 333 348 376 536-537}}
    {input 710 cfg {61 106 188 209 218 252 264 334 538}}
    {input 715 cfg {41 56 79 128 146 156 205 232 266 329 440 488 504-505 509}}
    {input 720 cfg {57 78 80-81 108-109 127 130 132 139 155 168 170 190-191 233 236 296-297 328 415 441 544-546}}
    {input 725 cfg {131 133 158 187 192-193 219 221 226-227 234 284 298 330 408 442 506 520-521}}
    {input 730 cfg {111-112 126 159-161 196 212 222 270 272-273 286-287 289 344 377 409 446}}
    {input 735 cfg {42 59 62-64 88 91 107 134 152 157 172-173 194 206-207 213 223 271 345 361 378 410 416 447 510 522 524 539 541-542}}
    {input 740 cfg {89 92 110 147-148 153-154 169 174 176 204 240-241 257 290 300 346 360 384 395-396 412 424-425 448-449 456 569 601 633 665}}
    {input 745 cfg {43 51 58 60 90 93 189 195 237 267 299 301 305-306 319 332 349 399-400 457 459 472-473 476 483 489 553 585 617 649 697 729 761 793}}
    {input 750 cfg {68 175 179 203 235 238-239 268-269 304 307 312 335-336 350 362 365-366 380 417-418 426-427 443 474 484 490 492 511 543 579 607 611 639 671 681 703 707 713 735 739 745 767 771 777 803}}
    {input 755 cfg {66 177 292 313-315 320 352-353 367 397-398 401-402 432-433 458 493-495 507 559 563 575 591 595 623 627 643 655 659 675 687 691 719 723 751 755 783 787 799}}
    {input 760 cfg {47-48 52 54 65 94-95 135 214 291 302 318 331 363 379 385 392-394 411 430 462-463 480 525 540 769 801}}
    {input 765 cfg {45 49 53 82 171 208 259 303 364 382-383 431 434 464-465 482 512 526 530-531 570 602 618 634 650 666 698 730 753 762 785 794}}
    {input 770 cfg {46 50 69 83 113 180 258 261 274-275 294 324 369 381 413 460-461 485 496 508 513 515 527-529 532 547 554 586 641 682 714 746 763 766 778 782 795 798}}
    {input 775 cfg {44 181 197 293 316-317 322 347 351 354-355 414 428 435 477 479 572 577 604 609 625 636 638 668 700 705 732 737 747 750 764 779 796}}
    {input 780 cfg {67 163 228 245 323 372 429 478 481 514 523 556 561 588 593 620 622 635 652 657 684 689 716 721 748 760 780 792}}
    {input 785 cfg {96 114-115 321 370 475 491 497-498 571 603 619 654 673 699 731 744 768 776 800}}
    {input 790 cfg {178 260 368 371 466-467 499 533 555 574 580 587 606 612 632 644 651 670 676 683 702 715 734 752 784}}
    {input 795 cfg {84 97-98 116-117 162 276-277 436 558 564 583 590 596 615-616 628 640 647 660 667 679 686 692 708 711 718 740 743 770 772 775 802 804 807}}
    {input 800 cfg {85-86 262 437 516-517 567-568 576 599-600 608 624 631 642 648 663 695 704 724 727 736 754 756 759 786 788 791}}
    {input 805 cfg {149 230 295 325-326 337-338 389 552 560 584 592 626 656 664 688 696 720 728 765 773 797 805}}
    {input 810 cfg {55 198 244 373 386 450-451 562 573 578 581 594 605 610 613 645 658 672 680 701 706 709 712 733 738 741 749 757 781 789}}
    {input 815 cfg {99 387-388 419-420 548 557 565 582 589 597 614 629 637 646 661 674 678 685 690 693 710 717 722 725 742 774 806}}
    {input 820 cfg {71 166-167 403-404 421 566 598 621 630 662 677 694 726 758 790}}
    {input 825 cfg {242 468 653}}
    {input 830 cfg {100-101 103 229 243 308 339 356 454 669}}
    {input 835 cfg {182 231 246 390 453 549-550}}
    {input 840 cfg {165 263}}
    {input 845 cfg {70 87 102 278-279 452}}
    {input 850 cfg {150 164 215 405 487}}
    {input 855 cfg {118 151 391 486}}
    {input 860 cfg {119 309 374}}
    {input 865 cfg {183 199 469 500}}
    {input 870 cfg {310 422 438 551}}
    {input 875 cfg {407 439}}
    {input 880 cfg {247 327}}
    {input 885 cfg {340 375 406 455}}
    {input 890 cfg {341 357 470-471 501 534}}
    {input 895 cfg {311 423 518-519}}
    {input 900 cfg {359 502 535}}
    {input 905 cfg {342 503}}
    {input 925 cfg {358}}
    {input 940 cfg {343}}
    {input 400 data_pipe_stall_req {}}
    {input 685 ingress_pipe_op_p0 {146}}
    {input 695 ingress_pipe_op_p0 {58 145}}
    {input 735 ingress_pipe_op_p0 {56}}
    {input 740 ingress_pipe_op_p0 {57}}
    {input 745 ingress_pipe_op_p0 {12-18 20-26}}
    {input 750 ingress_pipe_op_p0 {27}}
    {input 755 ingress_pipe_op_p0 {19}}
    {input 760 ingress_pipe_op_p0 {4-7}}
    {input 780 ingress_pipe_op_p0 {8-10}}
    {input 790 ingress_pipe_op_p0 {11}}
    {input 945 ingress_pipe_op_p0 {94-100 102-108}}
    {input 955 ingress_pipe_op_p0 {101 109}}
    {input 990 ingress_pipe_op_p0 {138}}
    {input 1000 ingress_pipe_op_p0 {136-137}}
    {input 1005 ingress_pipe_op_p0 {78-81 110-135}}
    {input 1050 ingress_pipe_op_p0 {0-2}}
    {input 1065 ingress_pipe_op_p0 {28-53 139}}
    {input 1070 ingress_pipe_op_p0 {3}}
    {input 1090 ingress_pipe_op_p0 {141 144}}
    {input 1095 ingress_pipe_op_p0 {54-55}}
    {input 1110 ingress_pipe_op_p0 {143}}
    {input 1120 ingress_pipe_op_p0 {140}}
    {input 1125 ingress_pipe_op_p0 {142}}
    {input 1235 ingress_pipe_op_p0 {69-71}}
    {input 1245 ingress_pipe_op_p0 {59-63 65-68 72-77 82-93}}
    {input 1275 ingress_pipe_op_p0 {64}}
    {input 365 ingress_pipe_stall_req {}}
    {input 385 maint_status {39}}
    {input 865 maint_status {33}}
    {input 890 maint_status {6-8 14-15}}
    {input 895 maint_status {9-12 16-17}}
    {input 900 maint_status {3-5 13}}
    {input 905 maint_status {2 20 32}}
    {input 910 maint_status {25-26}}
    {input 915 maint_status {31}}
    {input 920 maint_status {18 21}}
    {input 925 maint_status {24 30}}
    {input 930 maint_status {22}}
    {input 935 maint_status {19}}
    {input 940 maint_status {28 37}}
    {input 945 maint_status {27 38}}
    {input 950 maint_status {29 34 36}}
    {input 955 maint_status {1}}
    {input 960 maint_status {23 35}}
    {input 985 maint_status {0}}
    {input 1000 maint_status {40}}
    {input 385 mshr_pipe_free_count {6}}
    {input 390 mshr_pipe_free_count {4-5}}
    {input 395 mshr_pipe_free_count {1}}
    {input 415 mshr_pipe_free_count {2-3}}
    {input 425 mshr_pipe_free_count {0}}
    {input 750 mshr_pipe_free_index {4}}
    {input 780 mshr_pipe_free_index {5}}
    {input 785 mshr_pipe_free_index {3}}
    {input 865 mshr_pipe_free_index {0}}
    {input 880 mshr_pipe_free_index {1}}
    {input 895 mshr_pipe_free_index {2}}
    {input 505 mshr_pipe_join_ok_p3 {}}
    {input 1345 mshr_pipe_lookup_p1 {16}}
    {input 1380 mshr_pipe_lookup_p1 {17}}
    {input 1405 mshr_pipe_lookup_p1 {18}}
    {input 1480 mshr_pipe_lookup_p1 {19}}
    {input 1505 mshr_pipe_lookup_p1 {21}}
    {input 1535 mshr_pipe_lookup_p1 {20}}
    {input 1565 mshr_pipe_lookup_p1 {7 10}}
    {input 1570 mshr_pipe_lookup_p1 {0 5-6 8 11 13 15}}
    {input 1575 mshr_pipe_lookup_p1 {1-4 9 12 14}}
    {input 1580 mshr_pipe_lookup_p1 {22}}
    {input 435 part_flags {0-3 5 8-15}}
    {input 440 part_flags {7}}
    {input 445 part_flags {6}}
    {input 455 part_flags {4}}
    {input 695 part_flags {58}}
    {input 705 part_flags {62 117 182 189 198 206}}
    {input 710 part_flags {21 50 66 70 78 81 85 93 97 101 109 112-113 116 120-121 124-125 128-129 132-133 136-137 140-141 156 164 167 183 188 199 204}}
    {input 715 part_flags {37 45 49 52 73-74 77 80 84 88-89 92 96 100 104-105 108 150-151 158-159 175 190-191 194 205 207}}
    {input 720 part_flags {39 41 54 57 61 63-64 148 166 172 174 193 196}}
    {input 725 part_flags {20 28 36 44 46-47 60 68 71 76 79 176 186 192}}
    {input 730 part_flags {22 34 38 48 69 87 103 111 119 127 146 152 154 162 165 168 170 179 200 202}}
    {input 735 part_flags {17-18 23 25-26 30 33 42-43 53 65 72 83 91 95 99 107 115 123 131 135 139 143-145 147 149 153 155 160-161 163 169 171 173 177-178 180-181 184-185 187 195 197 201 203}}
    {input 740 part_flags {24 29 51 59 67 75 86 118 157}}
    {input 745 part_flags {16 31 35 55-56 82 90 98 102 106 110 114 122 130 134 138 142}}
    {input 750 part_flags {19 27 32 40}}
    {input 760 part_flags {94 126}}
    {output 345 pipe_data_cmd_p3 {38 49-74}}
    {output 350 pipe_data_cmd_p3 {33-37}}
    {output 355 pipe_data_cmd_p3 {39-40}}
    {output 365 pipe_data_cmd_p3 {42-44 46}}
    {output 370 pipe_data_cmd_p3 {41 45 47-48}}
    {output 410 pipe_data_cmd_p3 {76}}
    {output 415 pipe_data_cmd_p3 {75}}
    {output 430 pipe_data_cmd_p3 {25 31}}
    {output 435 pipe_data_cmd_p3 {22 78 87}}
    {output 440 pipe_data_cmd_p3 {14 23 77}}
    {output 450 pipe_data_cmd_p3 {21}}
    {output 465 pipe_data_cmd_p3 {32}}
    {output 615 pipe_data_cmd_p3 {16}}
    {output 630 pipe_data_cmd_p3 {18-20}}
    {output 635 pipe_data_cmd_p3 {17}}
    {output 775 pipe_data_cmd_p3 {15}}
    {output 805 pipe_data_cmd_p3 {13}}
    {output 850 pipe_data_cmd_p3 {24}}
    {output 885 pipe_data_cmd_p3 {80-83 85}}
    {output 890 pipe_data_cmd_p3 {79}}
    {output 895 pipe_data_cmd_p3 {0 84}}
    {output 915 pipe_data_cmd_p3 {86}}
    {output 945 pipe_data_cmd_p3 {1-12}}
    {output 950 pipe_data_cmd_p3 {26-30}}
    {output 680 pipe_err_event {89}}
    {output 810 pipe_err_event {1-5}}
    {output 825 pipe_err_event {23-26}}
    {output 830 pipe_err_event {61 63-67 70-71 73-74}}
    {output 840 pipe_err_event {55-56 60 75 77 81-84}}
    {output 845 pipe_err_event {45-54 57-59 62 68-69 72 76 78-80}}
    {output 850 pipe_err_event {28-31}}
    {output 860 pipe_err_event {86}}
    {output 865 pipe_err_event {0 7 16-22 27 88}}
    {output 870 pipe_err_event {43-44}}
    {output 875 pipe_err_event {6}}
    {output 880 pipe_err_event {8-10}}
    {output 885 pipe_err_event {33-36 38}}
    {output 890 pipe_err_event {32}}
    {output 895 pipe_err_event {37}}
    {output 915 pipe_err_event {39}}
    {output 960 pipe_err_event {85}}
    {output 1020 pipe_err_event {11-15 40-42 87}}
    {output 1105 pipe_ingress_hold {}}
    {output 450 pipe_ingress_outcome_p3 {9}}
    {output 515 pipe_ingress_outcome_p3 {10}}
    {output 530 pipe_ingress_outcome_p3 {6}}
    {output 560 pipe_ingress_outcome_p3 {8}}
    {output 580 pipe_ingress_outcome_p3 {7}}
    {output 630 pipe_ingress_outcome_p3 {16}}
    {output 655 pipe_ingress_outcome_p3 {4}}
    {output 690 pipe_ingress_outcome_p3 {5}}
    {output 720 pipe_ingress_outcome_p3 {3}}
    {output 800 pipe_ingress_outcome_p3 {2}}
    {output 825 pipe_ingress_outcome_p3 {1}}
    {output 860 pipe_ingress_outcome_p3 {0}}
    {output 930 pipe_ingress_outcome_p3 {11-15}}
    {output 395 pipe_maint_outcome_p3 {7}}
    {output 430 pipe_maint_outcome_p3 {14}}
    {output 450 pipe_maint_outcome_p3 {17}}
    {output 460 pipe_maint_outcome_p3 {16}}
    {output 520 pipe_maint_outcome_p3 {0 15}}
    {output 525 pipe_maint_outcome_p3 {8-13}}
    {output 555 pipe_maint_outcome_p3 {2}}
    {output 560 pipe_maint_outcome_p3 {18}}
    {output 570 pipe_maint_outcome_p3 {1}}
    {output 590 pipe_maint_outcome_p3 {5}}
    {output 595 pipe_maint_outcome_p3 {3}}
    {output 600 pipe_maint_outcome_p3 {4 6}}
    {output 775 pipe_maint_outcome_p3 {19}}
    {output 595 pipe_mshr_check_p2 {49}}
    {output 910 pipe_mshr_check_p2 {50}}
    {output 995 pipe_mshr_check_p2 {24}}
    {output 1000 pipe_mshr_check_p2 {1 4}}
    {output 1005 pipe_mshr_check_p2 {0}}
    {output 1020 pipe_mshr_check_p2 {2 10-13 18 28 30 32 34 42}}
    {output 1025 pipe_mshr_check_p2 {15-16 33 36}}
    {output 1030 pipe_mshr_check_p2 {6 22}}
    {output 1035 pipe_mshr_check_p2 {25-26 41}}
    {output 1040 pipe_mshr_check_p2 {23}}
    {output 1045 pipe_mshr_check_p2 {9 35}}
    {output 1050 pipe_mshr_check_p2 {8 21 29 37 39}}
    {output 1055 pipe_mshr_check_p2 {3 5 7 19 31 38}}
    {output 1060 pipe_mshr_check_p2 {14 17 20 40}}
    {output 1070 pipe_mshr_check_p2 {27}}
    {output 1115 pipe_mshr_check_p2 {47}}
    {output 1165 pipe_mshr_check_p2 {46}}
    {output 1175 pipe_mshr_check_p2 {44}}
    {output 1215 pipe_mshr_check_p2 {48}}
    {output 1240 pipe_mshr_check_p2 {43}}
    {output 1260 pipe_mshr_check_p2 {45}}
    {output 650 pipe_mshr_cmd_p3 {20}}
    {output 655 pipe_mshr_cmd_p3 {19}}
    {output 660 pipe_mshr_cmd_p3 {21-22}}
    {output 680 pipe_mshr_cmd_p3 {75-76}}
    {output 690 pipe_mshr_cmd_p3 {18}}
    {output 710 pipe_mshr_cmd_p3 {77}}
    {output 715 pipe_mshr_cmd_p3 {73 78}}
    {output 720 pipe_mshr_cmd_p3 {74}}
    {output 730 pipe_mshr_cmd_p3 {80}}
    {output 740 pipe_mshr_cmd_p3 {79}}
    {output 945 pipe_mshr_cmd_p3 {5-16}}
    {output 950 pipe_mshr_cmd_p3 {0-4}}
    {output 960 pipe_mshr_cmd_p3 {24-27 29}}
    {output 970 pipe_mshr_cmd_p3 {23 28}}
    {output 995 pipe_mshr_cmd_p3 {30}}
    {output 1015 pipe_mshr_cmd_p3 {32 34 36-38}}
    {output 1020 pipe_mshr_cmd_p3 {31 33 35 45-46 50 56-57 60 64 66}}
    {output 1025 pipe_mshr_cmd_p3 {39-43 47-48 51-52 54-55 58-59 61-63 67-68 70 72}}
    {output 1030 pipe_mshr_cmd_p3 {44 49 53 65 69 71}}
    {output 1060 pipe_mshr_cmd_p3 {17}}
    {output 1275 pipe_mshr_lookup_p1 {55}}
    {output 1450 pipe_mshr_lookup_p1 {35}}
    {output 1455 pipe_mshr_lookup_p1 {14 33 40-41}}
    {output 1460 pipe_mshr_lookup_p1 {34 37}}
    {output 1465 pipe_mshr_lookup_p1 {10 16 18 22 27 31-32 36 38-39 44 49}}
    {output 1470 pipe_mshr_lookup_p1 {11 24 28}}
    {output 1475 pipe_mshr_lookup_p1 {12-13 15 17 19-21 23 25-26 29-30 42-43 45-48}}
    {output 1505 pipe_mshr_lookup_p1 {8}}
    {output 1510 pipe_mshr_lookup_p1 {9}}
    {output 1520 pipe_mshr_lookup_p1 {54}}
    {output 1545 pipe_mshr_lookup_p1 {2 6 50 52-53}}
    {output 1550 pipe_mshr_lookup_p1 {51}}
    {output 1560 pipe_mshr_lookup_p1 {0 3 5 7}}
    {output 1565 pipe_mshr_lookup_p1 {1}}
    {output 1570 pipe_mshr_lookup_p1 {4}}
    {output 585 pipe_part_update_p3 {9}}
    {output 595 pipe_part_update_p3 {1 5}}
    {output 605 pipe_part_update_p3 {0 6 8}}
    {output 610 pipe_part_update_p3 {12}}
    {output 615 pipe_part_update_p3 {7 14}}
    {output 620 pipe_part_update_p3 {2}}
    {output 630 pipe_part_update_p3 {4 11}}
    {output 635 pipe_part_update_p3 {13}}
    {output 640 pipe_part_update_p3 {3}}
    {output 660 pipe_part_update_p3 {10}}
    {output 670 pipe_part_update_p3 {15}}
    {output 680 pipe_part_update_p3 {22}}
    {output 685 pipe_part_update_p3 {20}}
    {output 690 pipe_part_update_p3 {23 28}}
    {output 695 pipe_part_update_p3 {17 29}}
    {output 700 pipe_part_update_p3 {27}}
    {output 705 pipe_part_update_p3 {25}}
    {output 715 pipe_part_update_p3 {30}}
    {output 720 pipe_part_update_p3 {19}}
    {output 725 pipe_part_update_p3 {26 31}}
    {output 735 pipe_part_update_p3 {18 21}}
    {output 740 pipe_part_update_p3 {24}}
    {output 760 pipe_part_update_p3 {16}}
    {output 820 pipe_part_update_p3 {36}}
    {output 910 pipe_part_update_p3 {51}}
    {output 930 pipe_part_update_p3 {46}}
    {output 950 pipe_part_update_p3 {41}}
    {output 965 pipe_part_update_p3 {42-43 45}}
    {output 970 pipe_part_update_p3 {44}}
    {output 995 pipe_part_update_p3 {32 35}}
    {output 1005 pipe_part_update_p3 {33-34}}
    {output 1300 pipe_part_update_p3 {47 49-50}}
    {output 1305 pipe_part_update_p3 {48}}
    {output 1310 pipe_part_update_p3 {37-40}}
    {output 480 pipe_pred_lookup_p1 {9}}
    {output 520 pipe_pred_lookup_p1 {8}}
    {output 640 pipe_pred_lookup_p1 {10}}
    {output 985 pipe_pred_lookup_p1 {7}}
    {output 1020 pipe_pred_lookup_p1 {0-3}}
    {output 1030 pipe_pred_lookup_p1 {4-6}}
    {output 815 pipe_regs_commit_ack {}}
    {output 495 pipe_rsp_opcode_p0 {2}}
    {output 500 pipe_rsp_opcode_p0 {0-1}}
    {output 505 pipe_rsp_partition_p0 {0-3}}
    {output 410 pipe_rsp_slot_release_p3 {}}
    {output 655 pipe_rsp_slot_reserve_p0 {}}
    {output 360 pipe_sampler_access_p3 {53}}
    {output 870 pipe_sampler_access_p3 {46-49 51}}
    {output 880 pipe_sampler_access_p3 {45 50}}
    {output 905 pipe_sampler_access_p3 {8 52}}
    {output 920 pipe_sampler_access_p3 {35-44}}
    {output 930 pipe_sampler_access_p3 {0-3 7}}
    {output 940 pipe_sampler_access_p3 {4-6 9-34}}
    {output 985 pipe_stall {}}
    {output 615 pipe_victim_req_p2 {195}}
    {output 655 pipe_victim_req_p2 {196}}
    {output 925 pipe_victim_req_p2 {197}}
    {output 945 pipe_victim_req_p2 {202}}
    {output 1010 pipe_victim_req_p2 {176}}
    {output 1040 pipe_victim_req_p2 {184}}
    {output 1050 pipe_victim_req_p2 {181}}
    {output 1055 pipe_victim_req_p2 {188-189 191}}
    {output 1060 pipe_victim_req_p2 {6 8}}
    {output 1070 pipe_victim_req_p2 {5 187}}
    {output 1075 pipe_victim_req_p2 {13-14 179 182 190}}
    {output 1080 pipe_victim_req_p2 {1-2 11 180}}
    {output 1085 pipe_victim_req_p2 {3 10 12 15 186}}
    {output 1090 pipe_victim_req_p2 {0 4 40}}
    {output 1095 pipe_victim_req_p2 {9 29 59 77 185}}
    {output 1100 pipe_victim_req_p2 {7 64 178 183}}
    {output 1105 pipe_victim_req_p2 {34 58 65 70 76}}
    {output 1110 pipe_victim_req_p2 {22 41 46 82}}
    {output 1115 pipe_victim_req_p2 {35 52 88-89 94}}
    {output 1120 pipe_victim_req_p2 {32 47 53 71 83 101}}
    {output 1125 pipe_victim_req_p2 {28 44 95 98}}
    {output 1130 pipe_victim_req_p2 {16 23 62 80}}
    {output 1135 pipe_victim_req_p2 {106}}
    {output 1140 pipe_victim_req_p2 {17 26 38 50 68 104 107 177}}
    {output 1145 pipe_victim_req_p2 {110}}
    {output 1150 pipe_victim_req_p2 {31 56 74 79 86 100}}
    {output 1155 pipe_victim_req_p2 {30 33 42 61 97}}
    {output 1160 pipe_victim_req_p2 {20 39 43 45 48 51 60 63 78 81 92}}
    {output 1165 pipe_victim_req_p2 {36-37 49 66-67 69 108-109 111}}
    {output 1170 pipe_victim_req_p2 {55 96 99 102-103 105}}
    {output 1175 pipe_victim_req_p2 {18-19 21 24-25 27 72 75}}
    {output 1180 pipe_victim_req_p2 {54 57 73 85 90-91 93}}
    {output 1185 pipe_victim_req_p2 {84 87}}
    {output 1190 pipe_victim_req_p2 {154}}
    {output 1195 pipe_victim_req_p2 {194}}
    {output 1205 pipe_victim_req_p2 {134 146}}
    {output 1210 pipe_victim_req_p2 {114 162}}
    {output 1215 pipe_victim_req_p2 {161}}
    {output 1220 pipe_victim_req_p2 {170}}
    {output 1225 pipe_victim_req_p2 {121 126 133 135 145 147 153 174}}
    {output 1230 pipe_victim_req_p2 {163 169}}
    {output 1235 pipe_victim_req_p2 {122 137 150 165 171}}
    {output 1240 pipe_victim_req_p2 {118 132 144 175}}
    {output 1245 pipe_victim_req_p2 {123 125 127 138-139 155 164 173 199}}
    {output 1250 pipe_victim_req_p2 {113 141 143 149 152 166-168 192}}
    {output 1255 pipe_victim_req_p2 {142 151 160 172 193}}
    {output 1260 pipe_victim_req_p2 {115-116 124}}
    {output 1265 pipe_victim_req_p2 {112 117 119 129 131 136}}
    {output 1270 pipe_victim_req_p2 {120 157 159}}
    {output 1280 pipe_victim_req_p2 {148 158}}
    {output 1285 pipe_victim_req_p2 {140 156 200}}
    {output 1290 pipe_victim_req_p2 {128 130}}
    {output 1295 pipe_victim_req_p2 {198 201}}
    {output 535 pipe_wbb_alloc_p3 {11-12 14-41}}
    {output 540 pipe_wbb_alloc_p3 {0 5}}
    {output 550 pipe_wbb_alloc_p3 {1-2 8-10 13}}
    {output 560 pipe_wbb_alloc_p3 {4}}
    {output 570 pipe_wbb_alloc_p3 {3 6-7}}
    {output 700 pipe_wbb_alloc_p3 {54}}
    {output 800 pipe_wbb_alloc_p3 {53}}
    {output 805 pipe_wbb_alloc_p3 {43 48}}
    {output 810 pipe_wbb_alloc_p3 {50}}
    {output 815 pipe_wbb_alloc_p3 {51}}
    {output 820 pipe_wbb_alloc_p3 {52}}
    {output 825 pipe_wbb_alloc_p3 {42}}
    {output 830 pipe_wbb_alloc_p3 {49}}
    {output 850 pipe_wbb_alloc_p3 {46}}
    {output 855 pipe_wbb_alloc_p3 {44}}
    {output 870 pipe_wbb_alloc_p3 {45 47}}
    {output 380 pipe_wbb_lookup_p0 {0-6}}
    {output 405 pipe_wbb_lookup_p0 {7}}
    {output 485 pipe_wbb_lookup_p0 {50}}
    {output 495 pipe_wbb_lookup_p0 {10 22}}
    {output 500 pipe_wbb_lookup_p0 {8-9 11-21 23-49}}
    {input 1090 pred_pipe_row_p2 {12-13}}
    {input 1490 pred_pipe_row_p2 {10-11}}
    {input 1495 pred_pipe_row_p2 {3-6}}
    {input 1555 pred_pipe_row_p2 {8-9}}
    {input 1560 pred_pipe_row_p2 {7}}
    {input 1565 pred_pipe_row_p2 {1-2}}
    {input 1570 pred_pipe_row_p2 {0}}
    {input 520 pred_srrip_force {}}
    {input 450 regs_pipe_commit_req {}}
    {input 880 rsp_pipe_partition_p1 {0}}
    {input 915 rsp_pipe_partition_p1 {1}}
    {input 945 rsp_pipe_partition_p1 {2}}
    {input 965 rsp_pipe_partition_p1 {3}}
    {input 675 rsp_pipe_slot_available {}}
    {input 385 victim_pipe_result_p3 {2}}
    {input 400 victim_pipe_result_p3 {24}}
    {input 445 victim_pipe_result_p3 {12}}
    {input 450 victim_pipe_result_p3 {15}}
    {input 460 victim_pipe_result_p3 {16-17}}
    {input 465 victim_pipe_result_p3 {19}}
    {input 475 victim_pipe_result_p3 {18}}
    {input 485 victim_pipe_result_p3 {5 14}}
    {input 490 victim_pipe_result_p3 {6 13}}
    {input 500 victim_pipe_result_p3 {11}}
    {input 505 victim_pipe_result_p3 {9-10}}
    {input 510 victim_pipe_result_p3 {4}}
    {input 515 victim_pipe_result_p3 {7-8}}
    {input 760 victim_pipe_result_p3 {20}}
    {input 770 victim_pipe_result_p3 {22}}
    {input 785 victim_pipe_result_p3 {21 23}}
    {input 970 victim_pipe_result_p3 {1}}
    {input 990 victim_pipe_result_p3 {0}}
    {input 1060 victim_pipe_result_p3 {3}}
    {input 525 wake {3-4 19-20 35-36 51-52}}
    {input 530 wake {12 28 44 60}}
    {input 535 wake {6-8 13 15-16 22-24 29 31-32 38-40 45 47-48 54-56 61 63-64}}
    {input 540 wake {5 21 37 53}}
    {input 545 wake {10 14 17-18 25-26 30 33-34 41-42 46 50 58 62 65-66}}
    {input 550 wake {9 11 27 43 49 57 59}}
    {input 640 wake {115}}
    {input 650 wake {75}}
    {input 655 wake {84 99}}
    {input 660 wake {79 100 104 108 116}}
    {input 665 wake {76 80-81 87-88 92 107 119}}
    {input 670 wake {67 83 85-86 95-96 103 112 117-118 120-121 129}}
    {input 675 wake {77-78 93 102 111 114}}
    {input 680 wake {74 89-90 94 97 106}}
    {input 685 wake {101 105 109-110 113 122 127-128}}
    {input 690 wake {91}}
    {input 695 wake {68 71-72}}
    {input 700 wake {70}}
    {input 705 wake {69 73}}
    {input 710 wake {125}}
    {input 715 wake {98}}
    {input 720 wake {82 126 130}}
    {input 725 wake {123}}
    {input 745 wake {124}}
    {input 750 wake {1}}
    {input 755 wake {0}}
    {input 950 wake {2}}
    {input 375 wbb_pipe_free {12 23}}
    {input 380 wbb_pipe_free {13 17}}
    {input 390 wbb_pipe_free {11 14-16}}
    {input 395 wbb_pipe_free {18-22}}
    {input 610 wbb_pipe_free {3 5}}
    {input 620 wbb_pipe_free {2}}
    {input 635 wbb_pipe_free {4 7}}
    {input 645 wbb_pipe_free {9-10}}
    {input 650 wbb_pipe_free {8}}
    {input 675 wbb_pipe_free {0 6}}
    {input 705 wbb_pipe_free {1}}
    {input 1135 wbb_pipe_lookup_p1 {0}}
    {input 1160 wbb_pipe_lookup_p1 {1}}
    {input 1180 wbb_pipe_lookup_p1 {2}}
    {input 1235 wbb_pipe_lookup_p1 {3}}
    {input 1265 wbb_pipe_lookup_p1 {5}}
    {input 1280 wbb_pipe_lookup_p1 {4}}
    {input 1325 wbb_pipe_lookup_p1 {6}}
  }
  sfl_victim_sel {
    {input 405 cfg {3}}
    {input 440 cfg {4}}
    {input 460 cfg {5}}
    {input 475 cfg {6}}
    {input 485 cfg {7}}
    {input 500 cfg {2}}
    {input 505 cfg {1}}
    {input 595 cfg {14}}
    {input 600 cfg {8 10 12 16 18 20 22 24 26 28 30 32 34 36 38}}
    {input 615 cfg {9 11 13 15 17 19 21 23 25 27 29 31 33 35 37 39}}
    {input 645 cfg {74}}
    {input 650 cfg {72-73}}
    {input 655 cfg {0}}
    {input 660 cfg {136}}
    {input 665 cfg {120-121 184 200 251 255}}
    {input 670 cfg {248 253}}
    {input 680 cfg {104 122 143 216 254 283}}
    {input 685 cfg {76 250}}
    {input 690 cfg {40 75 137 185 201 210}}
    {input 695 cfg {77 129 138 140 249 256}}
    {input 700 cfg {141 145 186 202 217 224-225 280 282 285 444-445}}
    {input 705 cfg {105 123-125 142 144 211 220 265 281 288 333 348 376 536-537}}
    {input 710 cfg {61 106 188 209 218 252 264 334 538}}
    {input 715 cfg {41 56 79 128 146 156 205 232 266 329 440 488 504-505 509}}
    {input 720 cfg {57 78 80-81 108-109 127 130 132 139 155 168 170 190-191 233 236 296-297 328 415 441 544-546}}
    {input 725 cfg {131 133 158 187 192-193 219 221 226-227 234 284 298 330 408 442 506 520-521}}
    {input 730 cfg {111-112 126 159-161 196 212 222 270 272-273 286-287 289 344 377 409 446}}
    {input 735 cfg {42 59 62-64 88 91 107 134 152 157 172-173 194 206-207 213 223 271 345 361 378 410 416 447 510 522 524 539 541-542}}
    {input 740 cfg {89 92 110 147-148 153-154 169 174 176 204 240-241 257 290 300 346 360 384 395-396 412 424-425 448-449 456 569 601 633 665}}
    {input 745 cfg {43 51 58 60 90 93 189 195 237 267 299 301 305-306 319 332 349 399-400 457 459 472-473 476 483 489 553 585 617 649 697 729 761 793}}
    {input 750 cfg {68 175 179 203 235 238-239 268-269 304 307 312 335-336 350 362 365-366 380 417-418 426-427 443 474 484 490 492 511 543 579 607 611 639 671 681 703 707 713 735 739 745 767 771 777 803}}
    {input 755 cfg {66 177 292 313-315 320 352-353 367 397-398 401-402 432-433 458 493-495 507 559 563 575 591 595 623 627 643 655 659 675 687 691 719 723 751 755 783 787 799}}
    {input 760 cfg {47-48 52 54 65 94-95 135 214 291 302 318 331 363 379 385 392-394 411 430 462-463 480 525 540 769 801}}
    {input 765 cfg {45 49 53 82 171 208 259 303 364 382-383 431 434 464-465 482 512 526 530-531 570 602 618 634 650 666 698 730 753 762 785 794}}
    {input 770 cfg {46 50 69 83 113 180 258 261 274-275 294 324 369 381 413 460-461 485 496 508 513 515 527-529 532 547 554 586 641 682 714 746 763 766 778 782 795 798}}
    {input 775 cfg {44 181 197 293 316-317 322 347 351 354-355 414 428 435 477 479 572 577 604 609 625 636 638 668 700 705 732 737 747 750 764 779 796}}
    {input 780 cfg {67 163 228 245 323 372 429 478 481 514 523 556 561 588 593 620 622 635 652 657 684 689 716 721 748 760 780 792}}
    {input 785 cfg {96 114-115 321 370 475 491 497-498 571 603 619 654 673 699 731 744 768 776 800}}
    {input 790 cfg {178 260 368 371 466-467 499 533 555 574 580 587 606 612 632 644 651 670 676 683 702 715 734 752 784}}
    {input 795 cfg {84 97-98 116-117 162 276-277 436 558 564 583 590 596 615-616 628 640 647 660 667 679 686 692 708 711 718 740 743 770 772 775 802 804 807}}
    {input 800 cfg {85-86 262 437 516-517 567-568 576 599-600 608 624 631 642 648 663 695 704 724 727 736 754 756 759 786 788 791}}
    {input 805 cfg {149 230 295 325-326 337-338 389 552 560 584 592 626 656 664 688 696 720 728 765 773 797 805}}
    {input 810 cfg {55 198 244 373 386 450-451 562 573 578 581 594 605 610 613 645 658 672 680 701 706 709 712 733 738 741 749 757 781 789}}
    {input 815 cfg {99 387-388 419-420 548 557 565 582 589 597 614 629 637 646 661 674 678 685 690 693 710 717 722 725 742 774 806}}
    {input 820 cfg {71 166-167 403-404 421 566 598 621 630 662 677 694 726 758 790}}
    {input 825 cfg {242 468 653}}
    {input 830 cfg {100-101 103 229 243 308 339 356 454 669}}
    {input 835 cfg {182 231 246 390 453 549-550}}
    {input 840 cfg {165 263}}
    {input 845 cfg {70 87 102 278-279 452}}
    {input 850 cfg {150 164 215 405 487}}
    {input 855 cfg {118 151 391 486}}
    {input 860 cfg {119 309 374}}
    {input 865 cfg {183 199 469 500}}
    {input 870 cfg {310 422 438 551}}
    {input 875 cfg {407 439}}
    {input 880 cfg {247 327}}
    {input 885 cfg {340 375 406 455}}
    {input 890 cfg {341 357 470-471 501 534}}
    {input 895 cfg {311 423 518-519}}
    {input 900 cfg {359 502 535}}
    {input 905 cfg {342 503}}
    {input 925 cfg {358}}
    {input 940 cfg {343}}
    {input 435 part_flags {0-3 5 8-15}}
    {input 440 part_flags {7}}
    {input 445 part_flags {6}}
    {input 455 part_flags {4}}
    {input 695 part_flags {58}}
    {input 705 part_flags {62 117 182 189 198 206}}
    {input 710 part_flags {21 50 66 70 78 81 85 93 97 101 109 112-113 116 120-121 124-125 128-129 132-133 136-137 140-141 156 164 167 183 188 199 204}}
    {input 715 part_flags {37 45 49 52 73-74 77 80 84 88-89 92 96 100 104-105 108 150-151 158-159 175 190-191 194 205 207}}
    {input 720 part_flags {39 41 54 57 61 63-64 148 166 172 174 193 196}}
    {input 725 part_flags {20 28 36 44 46-47 60 68 71 76 79 176 186 192}}
    {input 730 part_flags {22 34 38 48 69 87 103 111 119 127 146 152 154 162 165 168 170 179 200 202}}
    {input 735 part_flags {17-18 23 25-26 30 33 42-43 53 65 72 83 91 95 99 107 115 123 131 135 139 143-145 147 149 153 155 160-161 163 169 171 173 177-178 180-181 184-185 187 195 197 201 203}}
    {input 740 part_flags {24 29 51 59 67 75 86 118 157}}
    {input 745 part_flags {16 31 35 55-56 82 90 98 102 106 110 114 122 130 134 138 142}}
    {input 750 part_flags {19 27 32 40}}
    {input 760 part_flags {94 126}}
    {input 670 pipe_part_update_p3 {37-39}}
    {input 675 pipe_part_update_p3 {40}}
    {input 680 pipe_part_update_p3 {47-50}}
    {input 975 pipe_part_update_p3 {33-34}}
    {input 990 pipe_part_update_p3 {32 35}}
    {input 1015 pipe_part_update_p3 {42 44-45}}
    {input 1020 pipe_part_update_p3 {43}}
    {input 1030 pipe_part_update_p3 {41}}
    {input 1050 pipe_part_update_p3 {46}}
    {input 1070 pipe_part_update_p3 {51}}
    {input 1165 pipe_part_update_p3 {36}}
    {input 1220 pipe_part_update_p3 {16}}
    {input 1245 pipe_part_update_p3 {18 21 24}}
    {input 1255 pipe_part_update_p3 {26 31}}
    {input 1265 pipe_part_update_p3 {19 30}}
    {input 1275 pipe_part_update_p3 {25}}
    {input 1285 pipe_part_update_p3 {17 27}}
    {input 1290 pipe_part_update_p3 {23 28-29}}
    {input 1300 pipe_part_update_p3 {20 22}}
    {input 1310 pipe_part_update_p3 {15}}
    {input 1325 pipe_part_update_p3 {10}}
    {input 1340 pipe_part_update_p3 {3}}
    {input 1345 pipe_part_update_p3 {13}}
    {input 1350 pipe_part_update_p3 {4}}
    {input 1355 pipe_part_update_p3 {11}}
    {input 1360 pipe_part_update_p3 {2}}
    {input 1365 pipe_part_update_p3 {7 14}}
    {input 1370 pipe_part_update_p3 {12}}
    {input 1375 pipe_part_update_p3 {0 6 8}}
    {input 1385 pipe_part_update_p3 {1 5}}
    {input 1395 pipe_part_update_p3 {9}}
    {input 995 pipe_stall {}}
    {input 685 pipe_victim_req_p2 {198 201}}
    {input 690 pipe_victim_req_p2 {128}}
    {input 695 pipe_victim_req_p2 {130 140 156 200}}
    {input 700 pipe_victim_req_p2 {148 158}}
    {input 710 pipe_victim_req_p2 {120}}
    {input 715 pipe_victim_req_p2 {112 117 119 129 131 136 157 159}}
    {input 720 pipe_victim_req_p2 {116 124}}
    {input 725 pipe_victim_req_p2 {115 142 151 160 172 193}}
    {input 730 pipe_victim_req_p2 {113 141 143 149 152 166-168 192}}
    {input 735 pipe_victim_req_p2 {123 125 127 138 155 164 173}}
    {input 740 pipe_victim_req_p2 {118 132 139 144 175 199}}
    {input 745 pipe_victim_req_p2 {137 150 165 171}}
    {input 750 pipe_victim_req_p2 {122 163 169}}
    {input 755 pipe_victim_req_p2 {121 126 133 135 147 153 174}}
    {input 760 pipe_victim_req_p2 {145 170}}
    {input 765 pipe_victim_req_p2 {161}}
    {input 770 pipe_victim_req_p2 {114}}
    {input 775 pipe_victim_req_p2 {134 146 162}}
    {input 785 pipe_victim_req_p2 {194}}
    {input 790 pipe_victim_req_p2 {154}}
    {input 795 pipe_victim_req_p2 {84 87}}
    {input 800 pipe_victim_req_p2 {54 57 90-91 93}}
    {input 805 pipe_victim_req_p2 {18 21 27 72-73 75 85}}
    {input 810 pipe_victim_req_p2 {19 24-25 55 96 99 103 105}}
    {input 815 pipe_victim_req_p2 {37 49 66-67 69 102 108-109 111}}
    {input 820 pipe_victim_req_p2 {20 36 39 43 45 48 51 60 63 78 81 92}}
    {input 825 pipe_victim_req_p2 {33 42 61 97}}
    {input 830 pipe_victim_req_p2 {30-31 56 74 79 86 100}}
    {input 840 pipe_victim_req_p2 {17 26 38 50 68 107 110 177}}
    {input 845 pipe_victim_req_p2 {104 106}}
    {input 850 pipe_victim_req_p2 {16 62}}
    {input 855 pipe_victim_req_p2 {23 28 44 80 95 98}}
    {input 860 pipe_victim_req_p2 {32 47 53 71 83 101}}
    {input 865 pipe_victim_req_p2 {52 94}}
    {input 870 pipe_victim_req_p2 {22 35 41 46 82 88-89}}
    {input 875 pipe_victim_req_p2 {34 58 65 76}}
    {input 880 pipe_victim_req_p2 {7 64 70 178}}
    {input 885 pipe_victim_req_p2 {29 59 77 183}}
    {input 890 pipe_victim_req_p2 {0 4 9 40 185}}
    {input 895 pipe_victim_req_p2 {3 10 12 15 186}}
    {input 900 pipe_victim_req_p2 {1 11}}
    {input 905 pipe_victim_req_p2 {2 13-14 179-180 182}}
    {input 910 pipe_victim_req_p2 {5 187 190}}
    {input 920 pipe_victim_req_p2 {6 8}}
    {input 925 pipe_victim_req_p2 {188-189 191}}
    {input 930 pipe_victim_req_p2 {181}}
    {input 940 pipe_victim_req_p2 {184}}
    {input 975 pipe_victim_req_p2 {176}}
    {input 1040 pipe_victim_req_p2 {202}}
    {input 1055 pipe_victim_req_p2 {197}}
    {input 1330 pipe_victim_req_p2 {196}}
    {input 1365 pipe_victim_req_p2 {195}}
    {output 920 victim_pipe_result_p3 {3}}
    {output 990 victim_pipe_result_p3 {0}}
    {output 1010 victim_pipe_result_p3 {1}}
    {output 1195 victim_pipe_result_p3 {23}}
    {output 1200 victim_pipe_result_p3 {21}}
    {output 1210 victim_pipe_result_p3 {22}}
    {output 1220 victim_pipe_result_p3 {20}}
    {output 1465 victim_pipe_result_p3 {7}}
    {output 1470 victim_pipe_result_p3 {4 8}}
    {output 1475 victim_pipe_result_p3 {10}}
    {output 1480 victim_pipe_result_p3 {9 11}}
    {output 1490 victim_pipe_result_p3 {6 13}}
    {output 1495 victim_pipe_result_p3 {5}}
    {output 1500 victim_pipe_result_p3 {14}}
    {output 1505 victim_pipe_result_p3 {18}}
    {output 1515 victim_pipe_result_p3 {19}}
    {output 1520 victim_pipe_result_p3 {16-17}}
    {output 1530 victim_pipe_result_p3 {15}}
    {output 1535 victim_pipe_result_p3 {12}}
    {output 1580 victim_pipe_result_p3 {24}}
    {output 1595 victim_pipe_result_p3 {2}}
  }
  sfl_wbb {
    {input 1185 axi_wbb_write_req_ready {}}
    {input 725 axi_wbb_write_rsp {1}}
    {input 750 axi_wbb_write_rsp {5-6}}
    {input 755 axi_wbb_write_rsp {3}}
    {input 760 axi_wbb_write_rsp {4}}
    {input 765 axi_wbb_write_rsp {2}}
    {input 955 axi_wbb_write_rsp {0}}
    {input 760 axi_wbb_write_rsp_valid {}}
    {input 935 data_wbb_data_p5 {589}}
    {input 1030 data_wbb_data_p5 {584-588}}
    {input 1365 data_wbb_data_p5 {8-71}}
    {input 1605 data_wbb_data_p5 {322}}
    {input 1610 data_wbb_data_p5 {326}}
    {input 1620 data_wbb_data_p5 {6 323 577 579}}
    {input 1625 data_wbb_data_p5 {5 284 299 315 321 324-325 481 509 512 578 580-583}}
    {input 1630 data_wbb_data_p5 {7 463 467 471 478 486 497-499 517}}
    {input 1635 data_wbb_data_p5 {2 268-269 283 298 314 476 488 491 500 504 574}}
    {input 1640 data_wbb_data_p5 {3 264 277 281 292 308-309 312 392 399 429 436 438 445 459 462 482-483 506 513 519 524 528-529 538 543-544 553 558-559 569 571 575}}
    {input 1645 data_wbb_data_p5 {267 274 276 278 286 289 296 301 304 313 317-318 327 401 403 414 418 435 439 447 449 456 466 468-469 479-480 484 492-493 495-496 503 510-511 514-515 522 534-537 549-551 566-568}}
    {input 1650 data_wbb_data_p5 {193 195-196 198 270-272 275 291 293 300 302 393 395 404-405 409 413 419-420 424 426 433-434 437 440-442 444 450-451 453 458 470 485 494 501 518 521 523 542 552 557 561 565 573}}
    {input 1655 data_wbb_data_p5 {0 194 197 266 280 282 285 287 290 297 316 319 385-390 457 461 464-465 472-475 477 487 489-490 502 505 507-508 516 527 563}}
    {input 1660 data_wbb_data_p5 {139 142-143 153-154 157-158 168 172-173 184 188-189 199 257-258 262 265 273 279 288 294-295 303 320 328-330 338-339 341-342 354-355 394 422 431 448 460 525-526 530-532 539 541 545-547 554-556 560 562 570 572 576}}
    {input 1665 data_wbb_data_p5 {205-206 210 225 249-251 260-261 305-307 310-311 402 406-408 410 415-417 421 423 425 430 432 443 446 452 455 520 533 564}}
    {input 1670 data_wbb_data_p5 {4 138 145 147 151-152 159-160 165 175 177-179 181-183 222-223 334 346-347 379-380 396 400 412 427 540 548}}
    {input 1675 data_wbb_data_p5 {113-114 116 174 190 201 227 230 240 259 369 372-373 397-398 411 428 454}}
    {input 1680 data_wbb_data_p5 {90 121 140 144 146 149 155-156 161 164 169-171 176 180 185 191-192 202 215-216 226 229 231 242-244 331 335 340 343-344 353 356-360 370-371 374-375 384 391}}
    {input 1685 data_wbb_data_p5 {105 115 136 141 186 204 208 211-212 214 218-221 233-235 238 241 245-247 252-253 256 332-333 345 350 352 363 365 378 381}}
    {input 1690 data_wbb_data_p5 {1 78 92 162 166-167 187 200 203 207 209 213 217 224 228 232 237 239 248 254-255 263 336-337 349 351 361-362 364 366-368 376 382-383}}
    {input 1695 data_wbb_data_p5 {72 77 85 93 99 107-108 123-124 131 137 163 236 377}}
    {input 1700 data_wbb_data_p5 {83-84 98 130 148 150 348}}
    {input 1705 data_wbb_data_p5 {76 100 125}}
    {input 1710 data_wbb_data_p5 {79 81 87 91 95-97 109-111 122 126-127 129 133}}
    {input 1715 data_wbb_data_p5 {73 80 82 94 101 106 112 117 128 132}}
    {input 1720 data_wbb_data_p5 {102 119}}
    {input 1725 data_wbb_data_p5 {75 86 104 118 120 135}}
    {input 1730 data_wbb_data_p5 {89}}
    {input 1735 data_wbb_data_p5 {88 134}}
    {input 1740 data_wbb_data_p5 {74 103}}
    {input 995 pipe_stall {}}
    {input 1110 pipe_wbb_alloc_p3 {45 47}}
    {input 1125 pipe_wbb_alloc_p3 {44}}
    {input 1130 pipe_wbb_alloc_p3 {46}}
    {input 1150 pipe_wbb_alloc_p3 {49}}
    {input 1155 pipe_wbb_alloc_p3 {42}}
    {input 1160 pipe_wbb_alloc_p3 {52}}
    {input 1165 pipe_wbb_alloc_p3 {51}}
    {input 1175 pipe_wbb_alloc_p3 {43 48 50}}
    {input 1185 pipe_wbb_alloc_p3 {53}}
    {input 1280 pipe_wbb_alloc_p3 {54}}
    {input 1410 pipe_wbb_alloc_p3 {3 6-7}}
    {input 1425 pipe_wbb_alloc_p3 {4}}
    {input 1430 pipe_wbb_alloc_p3 {1-2 8-10 13}}
    {input 1440 pipe_wbb_alloc_p3 {0 5}}
    {input 1445 pipe_wbb_alloc_p3 {11-12 14-41}}
    {input 1480 pipe_wbb_lookup_p0 {8-9 11-21 23 26-31 33-38 41-48}}
    {input 1485 pipe_wbb_lookup_p0 {10 22 24-25 32 39-40 49}}
    {input 1495 pipe_wbb_lookup_p0 {50}}
    {input 1580 pipe_wbb_lookup_p0 {7}}
    {input 1605 pipe_wbb_lookup_p0 {0-6}}
    {output 1235 wbb_any_free {}}
    {output 1015 wbb_axi_write_req {631}}
    {output 1020 wbb_axi_write_req {626-630}}
    {output 1180 wbb_axi_write_req {0-583}}
    {output 1215 wbb_axi_write_req {585-588 590 595-608 610-612 614-624}}
    {output 1225 wbb_axi_write_req {584 589 591-594 609 613 625}}
    {output 1440 wbb_axi_write_req_valid {}}
    {output 1275 wbb_pipe_free {1}}
    {output 1305 wbb_pipe_free {0 6}}
    {output 1330 wbb_pipe_free {8}}
    {output 1335 wbb_pipe_free {9-10}}
    {output 1345 wbb_pipe_free {4 7}}
    {output 1365 wbb_pipe_free {2}}
    {output 1370 wbb_pipe_free {3 5}}
    {output 1585 wbb_pipe_free {18-19 21}}
    {output 1590 wbb_pipe_free {11 14-16 20 22}}
    {output 1600 wbb_pipe_free {13 17}}
    {output 1605 wbb_pipe_free {12 23}}
    {output 655 wbb_pipe_lookup_p1 {6}}
    {output 700 wbb_pipe_lookup_p1 {4}}
    {output 720 wbb_pipe_lookup_p1 {5}}
    {output 745 wbb_pipe_lookup_p1 {3}}
    {output 800 wbb_pipe_lookup_p1 {2}}
    {output 820 wbb_pipe_lookup_p1 {1}}
    {output 845 wbb_pipe_lookup_p1 {0}}
    {output 950 wbb_tracker_busy {8 15 30 32 51}}
    {output 955 wbb_tracker_busy {0 11 24 31 36-39 61-63}}
    {output 960 wbb_tracker_busy {48}}
    {output 965 wbb_tracker_busy {1-7 9-10 12-14 16-23 25-29 33-35 40-47 49-50 52-60}}
    {output 1040 wbb_tracker_error {8 17 54}}
    {output 1045 wbb_tracker_error {1 4 7 10 15-16 18 26 30 32-33 35 39 42-43 49 51 55-56 61}}
    {output 1050 wbb_tracker_error {6 21 24-25 34 53 58}}
    {output 1060 wbb_tracker_error {2 62}}
    {output 1065 wbb_tracker_error {3 5 12-14 20 23 27-29 36-38 41 45-46 48 52 59 63}}
    {output 1070 wbb_tracker_error {0 9 11 19 22 31 40 44 47 50 57 60}}
    {output 1430 wbb_tracker_freed {8 24 40}}
    {output 1435 wbb_tracker_freed {6-7 14-15 22-23 30-31 38-39 46-47 54-56 62-63}}
    {output 1440 wbb_tracker_freed {11 27 43 59}}
    {output 1445 wbb_tracker_freed {2-5 10 12-13 18-21 26 29 34-35 37 42 50-51 58 61}}
    {output 1450 wbb_tracker_freed {9 25 28 36 41 44-45 52-53 60}}
    {output 1455 wbb_tracker_freed {0-1 16-17 33 48-49 57}}
    {output 1460 wbb_tracker_freed {32}}
  }
}
# END GENERATED BUDGETS

# PART BUDGETS
# The parts of a large unit, each laid out as its own top, get a generated
# block per unit here (make pnr-part-budgets).
set part_port_budgets {}
# BEGIN GENERATED PART BUDGETS sfl_mshr
# Written by syn/port_budget.py --parent sfl_mshr from the synthesized port timing
# of its parts and its own budgets above, with 100 ps of route between parts.
dict set part_port_budgets sfl_fill_engine {
  {input 585 axi_mshr_read_rsp {522}}
  {input 590 axi_mshr_read_rsp {524}}
  {input 595 axi_mshr_read_rsp {521}}
  {input 615 axi_mshr_read_rsp {523}}
  {input 620 axi_mshr_read_rsp {525}}
  {input 660 axi_mshr_read_rsp {526}}
  {input 1135 axi_mshr_read_rsp {0}}
  {input 1140 axi_mshr_read_rsp {122 520}}
  {input 1165 axi_mshr_read_rsp {1-8 204-211 215-216 219 223 226 231 234 237-238 255-263 266-268 275 281 284 289 292 295-296 299 302-304 306-309 312-313 321-322 327-328 331 344-346 349-351 355 358-359 363-364 366-369 372-373 376 382-383 391 395-398 401-402 408-411 413-414 418 423 428-429 436-437 441-442 446-447 449-450 455 457-458 474-475 478-483 485 489-490 494-495 497-500 505-506 518-519}}
  {input 1170 axi_mshr_read_rsp {9-121 123-203 212-214 217-218 220-222 224-225 227-230 232-233 235-236 239-254 264-265 269-274 276-280 282-283 285-288 290-291 293-294 297-298 300-301 305 310-311 314-320 323-326 329-330 332-343 347-348 352-354 356-357 360-362 365 370-371 374-375 377-381 384-390 392-394 399-400 403-407 412 415-417 419-422 424-427 430-435 438-440 443-445 448 451-454 456 459-473 476-477 484 486-488 491-493 496 501-504 507-517}}
  {input 590 axi_mshr_read_rsp_valid {}}
  {input 875 data_mshr_fill_ready {}}
  {output 410 fill_table_claim_f0 {6}}
  {output 765 fill_table_claim_f0 {5}}
  {output 790 fill_table_claim_f0 {4}}
  {output 795 fill_table_claim_f0 {2}}
  {output 825 fill_table_claim_f0 {0-1 3}}
  {output 1005 fill_table_release_f5 {2}}
  {output 1010 fill_table_release_f5 {0-1}}
  {output 1015 fill_table_release_f5 {3-5}}
  {output 1055 fill_table_release_f5 {6}}
  {output 575 fill_table_write_f3 {6}}
  {output 1035 fill_table_write_f3 {4-5}}
  {output 1045 fill_table_write_f3 {2}}
  {output 1065 fill_table_write_f3 {1}}
  {output 1070 fill_table_write_f3 {0 3}}
  {output 945 fill_target_read_addr_f1 {0}}
  {output 955 fill_target_read_addr_f1 {1}}
  {output 960 fill_target_read_addr_f1 {2}}
  {output 975 fill_target_read_addr_f1 {3-6}}
  {output 990 fill_target_read_addr_f1 {8}}
  {output 995 fill_target_read_addr_f1 {7}}
  {output 410 fill_target_read_en_f1 {}}
  {input 920 ingress_mshr_wdb_grant {}}
  {input 705 ingress_wdb_rdata {8-9 16 24 32 40-43 48 59 64}}
  {input 710 ingress_wdb_rdata {10-11 65-67}}
  {input 715 ingress_wdb_rdata {33-34}}
  {input 720 ingress_wdb_rdata {25 28-29 35}}
  {input 725 ingress_wdb_rdata {13 15 17 23 26-27 30-31 39 44-47 49 55-56 60 71}}
  {input 730 ingress_wdb_rdata {12 14 18-22 36-38 50-54 57-58 61-63 68-70}}
  {input 745 ingress_wdb_rdata {2}}
  {input 750 ingress_wdb_rdata {4}}
  {input 755 ingress_wdb_rdata {0-1 5-7 72 75-79 83 85 87-88 90-93 95-99 101 105 107-111 114 116-117 119 122-127 131-134 138-140 142-143 145-147 149 151-162 164-173 175-178 181-185 188-189 192-198 200-201 203-225 227-228 230-235 237-240 242-244 248-258 260-264 266-278 280 282-289 291-292 296-305 307-309 313-326 328-347 349-351 353-367 369-376 378-395 399 401 403-406 408-410 413 415-427 429-431 433-434 436-438 440-444 446-453 455-458 461-462 466-477 479-496 498-515 517-518 521-526 528-539 541-542 545-547 549-558 560-564 566-577 580-583}}
  {input 760 ingress_wdb_rdata {3}}
  {input 765 ingress_wdb_rdata {73-74 80-82 84 86 89 94 100 102-104 106 112-113 115 118 120-121 128-130 135-137 141 144 148 150 163 174 179-180 186-187 190-191 199 202 226 229 236 241 245-247 259 265 279 281 290 293-295 306 310-312 327 348 352 368 377 396-398 400 402 407 411-412 414 428 432 435 439 445 454 459-460 463-465 478 497 516 519-520 527 540 543-544 548 559 565 578-579}}
  {output 425 mshr_axi_read_rsp_ready {}}
  {output 1085 mshr_data_fill {530}}
  {output 1105 mshr_data_fill {524-529 531}}
  {output 1205 mshr_data_fill {0}}
  {output 1210 mshr_data_fill {362}}
  {output 1225 mshr_data_fill {7}}
  {output 1230 mshr_data_fill {474}}
  {output 1235 mshr_data_fill {169 249 269 346 392}}
  {output 1240 mshr_data_fill {9 15 235 335 485 493 497}}
  {output 1250 mshr_data_fill {2-5 370 435 463}}
  {output 1255 mshr_data_fill {1 6 49 55 73 79 163 322 354 378 386 396 410 460}}
  {output 1260 mshr_data_fill {41 61 68 77 105 125 132 141 143 147 177 196 204 232 237 240 253-254 268 282 323 332 339 342 356 372 374 377 400 413 425 433 443 498 500}}
  {output 1265 mshr_data_fill {32 72 173 185 189 329-330 429 456 505}}
  {output 1270 mshr_data_fill {350}}
  {output 1275 mshr_data_fill {65 170 361 373 450 458 467 484}}
  {output 1280 mshr_data_fill {12-14 16-17 19 26 34 54 67 76 81 84 94 101 107 109 113 115 118 121 123 130 134 144 154-155 178 195 197 199 201 203 207 211-212 220 233 251 255 266 280 283-284 288 292 297 305 311 324 341 344 347-349 364 369 371 381 385 388 399 403-404 411 436 449 451-452 457 465 470 475 480 482 487 489 501 506 511-512 514 516}}
  {output 1285 mshr_data_fill {22-23 27 45 53 69 71 78 80 89 136-137 164 171-172 174 183 188 205 210 250 260 270 275 281 306 313 315 331 336-338 343 352 357-359 379 383 393 395 397-398 414 419 421 427 432 440-442 461 468 488}}
  {output 1290 mshr_data_fill {11 63 124 138 351 401 444 507}}
  {output 1300 mshr_data_fill {10 24 37 48 129 133 145 162 175 187 191 194 198 208 230 272 286-287 481 494}}
  {output 1305 mshr_data_fill {8 20 25 28-30 33 35-36 38-39 42-44 46-47 50-52 56-59 66 70 74-75 83 85-87 90-92 98 100 102 106 112 116-117 119-120 122 127-128 131 135 140 146 148-151 157 159 166-168 179-181 184 186 190 192-193 200 209 213-215 226-229 234 238-239 241-248 252 257-259 262-265 267 271 273-274 276 278 290-291 293-295 298-304 307-310 312 321 326-328 333-334 340 345 353 355 360 363 365-366 380 382 384 387 389-391 394 405-408 412 430 434 437 439 453-455 459 462 464 466 469 471-473 476-479 483 486 490-492 495-496 499 502-504 508-510 513 515 517-519}}
  {output 1310 mshr_data_fill {18 21 31 60 62 82 88 95-97 99 103-104 108 110-111 114 126 142 153 156 158 161 165 176 182 202 206 216-219 221-225 231 236 256 261 277 279 285 289 296 314 316-320 325 367-368 375-376 402 409 415-418 420 422-424 426 428 431 438 445-446}}
  {output 1315 mshr_data_fill {40 64 93 139 152 160 447-448}}
  {output 1555 mshr_data_fill {532}}
  {output 1605 mshr_data_fill {520-521 523}}
  {output 1610 mshr_data_fill {522}}
  {output 1240 mshr_freed {57}}
  {output 1255 mshr_freed {56}}
  {output 1260 mshr_freed {15 63}}
  {output 1265 mshr_freed {31 59}}
  {output 1270 mshr_freed {58}}
  {output 1275 mshr_freed {2}}
  {output 1280 mshr_freed {3 6}}
  {output 1285 mshr_freed {1 5}}
  {output 1290 mshr_freed {4 24}}
  {output 1295 mshr_freed {34 42-43 46 60-61}}
  {output 1300 mshr_freed {7 22-23 27 30 38 55}}
  {output 1305 mshr_freed {10-11 26 35 39 44 47}}
  {output 1310 mshr_freed {0 18-19 28-29 45 51 53-54}}
  {output 1315 mshr_freed {9 13-14 16 20-21 25 36 40 50 52 62}}
  {output 1320 mshr_freed {12 33 37 49}}
  {output 1325 mshr_freed {17 32 41}}
  {output 1330 mshr_freed {8}}
  {output 1340 mshr_freed {48}}
  {output 1145 mshr_ingress_wdb_free {1 4}}
  {output 1150 mshr_ingress_wdb_free {0 2}}
  {output 1155 mshr_ingress_wdb_free {3}}
  {output 1170 mshr_ingress_wdb_free {5}}
  {output 875 mshr_ingress_wdb_read {4}}
  {output 880 mshr_ingress_wdb_read {0-3}}
  {output 1345 mshr_ingress_wdb_read {5}}
  {output 965 mshr_rsp_fill_push {0-532}}
  {output 1025 mshr_rsp_fill_push {533}}
  {output 1065 mshr_rsp_fill_push_valid {}}
  {input 1040 rsp_mshr_fill_freed {}}
  {input 550 table_fill_entries {1649 1715 2045 2111}}
  {input 555 table_fill_entries {461 527 593 1121 1187 1648 1714 1847 2044 2110}}
  {input 560 table_fill_entries {64-65 131 526 659 989 1055 1120 1186 1517 1781 1913 1979 2705}}
  {input 565 table_fill_entries {130 460 592 658 1054 1253 1583 1846 1978 2176-2177 2243 2573 2639 2771 3101 3167 3232-3233 3761 4157}}
  {input 570 table_fill_entries {197 329 725 857 988 1319 1516 1582 1780 1912 2048 2242 2638 2704 2770 3166 3299 3760 3827 4223}}
  {input 575 table_fill_entries {2 263 395 791 856 923 992 1058 1252 1318 1385 1451 2309 2312 2441 2572 2837 2969 3035 3100 3104 3236 3298 3302 3365 3629 3632 3698 3826 3893 3896 4025 4028 4156 4222}}
  {input 580 table_fill_entries {68 196 200 262 328 332 394 464 596 724 728 790 860 922 1124 1256 1384 1388 1450 1520 1586 1652 1718 1784 1916 2180 2313 2375 2507 2708 2840 2903 2906 3034 3237 3368 3431 3434 3500 3695 3764 3897 3959 4091 4094 4160}}
  {input 585 table_fill_entries {3 69 134 201 266 333 398 465 530 597 662-663 729 794 861 926 993 1125 1190 1257 1322 1389 1454 1521 1653 1719 1785 1850 1917 1982 2049 2114 2181 2246 2308 2374 2378 2440 2444-2445 2506 2510 2576-2577 2642-2643 2709 2774-2775 2836 2841 2902 2907 2968 2972-2973 3038 3105 3170 3303 3364 3369 3430 3435 3497 3501 3563 3566 3628 3633 3694 3699 3765 3830-3831 3892 3958 3962 4024 4029 4090 4095 4161}}
  {input 590 table_fill_entries {1 67 135 265 267 331 399 531 795 927 1059 1123 1191 1323 1387 1455 1587 1851 1983 2115 2247 2379 2511 3039 3171 3562 3567 3963}}
  {input 595 table_fill_entries {1057 1321 2113 2179 2245 2377 2443 2509 2575 2641 2707 2773 2839 2905 3037 3103 3235 3367 3496 3499 3565 3631 3763 3961}}
  {input 600 table_fill_entries {133 199 1255 1651 1783 1915 2047 2311 2971 3169 3301 3433 3697 3829 4027 4159}}
  {input 605 table_fill_entries {397 463 1189 1453 1519 1585 1717 1849 1981 3234 3762 3894-3895 4093}}
  {input 610 table_fill_entries {2178 2310 2442 2574 2640 2706 2772 2838 2970 3036 3102 3168 3300 3366 3498 3564 3630 3696 3828 3960 4026 4092 4158}}
  {input 615 table_fill_entries {132 264 396 529 595 661 727 793 859 925 991 1188 1320 1452 2112 2244 2376 2508 2904 3432}}
  {input 620 table_fill_entries {594 660 792 924 990 1782 1848}}
  {input 625 table_fill_entries {528 1056}}
  {input 630 table_fill_entries {0 198 330 462 1254 1386 1518 1716 1980}}
  {input 635 table_fill_entries {726 858 1584 1650 1914}}
  {input 640 table_fill_entries {1122}}
  {input 645 table_fill_entries {66 2046}}
  {input 910 table_fill_entries {733 2317 2319 2713 2845 3109 3901}}
  {input 915 table_fill_entries {7 9 21 72-73 80-87 139 153 204-205 207 212-219 271 273 336-337 344-351 403 405 468-469 471 476-483 535 537 549 600-601 608-615 667 669 681 732 740-747 799 864-865 872-879 931 933 945 996-997 1004-1011 1063 1065 1128-1129 1136-1143 1195 1197 1260-1261 1268-1275 1327 1329 1393 1400-1407 1459 1461 1524-1525 1532-1539 1591 1593 1656-1657 1664-1671 1723 1725 1737 1788-1789 1791 1796-1803 1855 1857 1920-1921 1928-1935 1987 1989 2052-2053 2060-2067 2119 2121 2133 2185 2192-2199 2251 2265 2316 2324-2331 2383 2449 2456-2463 2515 2517 2529 2581 2588-2595 2647 2649 2661 2720-2727 2779 2781 2793 2844 2852-2859 2911 2913 2925 2977 2984-2991 3043 3045 3057 3108 3116-3123 3175 3177 3240-3241 3248-3255 3307 3309 3321 3373 3380-3387 3439 3441 3505 3507 3512-3519 3571 3636-3637 3644-3651 3703 3717 3769 3776-3783 3835 3837 3849 3900 3908-3915 3967 3969 4032-4033 4035 4040-4047 4099 4101 4113 4165 4172-4179}}
  {input 920 table_fill_entries {6 14-20 70-71 75 138 146-152 202-203 270 278-285 335 339 402 410-417 467 534 542-548 598-599 603 607 666 674-680 730-731 735-737 739 798 801 806-813 862-863 867 930 938-944 994-995 999-1001 1062 1070-1077 1127 1131 1194 1202-1209 1258-1259 1263 1326 1334-1341 1391-1392 1395 1458 1466-1473 1523 1527 1590 1598-1605 1654-1655 1659 1722 1730-1736 1786-1787 1792-1794 1854 1862-1869 1919 1923 1986 1994-2001 2050-2051 2055 2118 2126-2132 2182-2184 2187 2250 2253 2258-2264 2314-2315 2382 2385 2390-2397 2446-2448 2451 2514 2522-2528 2578-2580 2583 2646 2654-2660 2710-2712 2715 2719 2778 2786-2792 2842-2843 2847 2910 2918-2924 2974-2976 2979 3042 3050-3056 3106-3107 3111 3174 3182-3189 3238-3239 3243 3306 3314-3320 3370-3372 3375 3438 3446-3453 3503-3504 3570 3578-3585 3634-3635 3639 3702 3705 3710-3716 3766-3768 3771 3834 3842-3848 3898-3899 3903 3907 3966 3974-3981 4030-4031 4098 4106-4112 4162-4164 4167}}
  {input 925 table_fill_entries {4-5 11-13 76-77 136-137 141-143 210 268-269 274-275 334 340-342 400-401 406-407 466 472-473 532-533 538 540-541 664-665 670-672 738 796-797 868-871 928-929 1060-1061 1068-1069 1126 1132-1134 1192-1193 1200-1201 1264-1265 1324-1325 1332-1333 1390 1396-1399 1456-1457 1465 1522 1528-1529 1588-1589 1596-1597 1660-1661 1720-1721 1728-1729 1852-1853 1860 1918 1924-1925 1984-1985 1992-1993 2056-2057 2059 2116-2117 2124-2125 2188-2189 2248-2249 2256-2257 2320-2321 2380-2381 2388 2452-2453 2512-2513 2520-2521 2584-2587 2644-2645 2652-2653 2716-2718 2776-2777 2784-2785 2848-2849 2908-2909 2980-2981 3040-3041 3049 3112-3113 3172-3173 3179 3244-3245 3304-3305 3376-3377 3436-3437 3445 3502 3508-3511 3568-3569 3573 3577 3640-3641 3700-3701 3707 3709 3772-3773 3775 3832-3833 3840-3841 3906 3964-3965 4036-4037 4096-4097 4102 4105 4168-4169}}
  {input 930 table_fill_entries {10 79 144-145 208-209 211 539 604 606 934-935 1002-1003 1135 1266-1267 1462-1464 1530-1531 1663 1795 2191 2455 3048 3115 3178 3310-3311 3442-3444 3576 3643 3706 3708 3970-3971 4039 4103-4104}}
  {input 935 table_fill_entries {78 343 408-409 605 673 802 804-805 936-937 1067 1330-1331 1594-1595 1662 1726-1727 1858-1859 1861 1927 1990-1991 2058 2190 2254-2255 2322 2386 2389 2454 2519 2650-2651 2783 2914 2916-2917 3046-3047 3114 3180-3181 3246 3313 3642 3839 3904-3905 3972-3973 4038 4170}}
  {input 940 table_fill_entries {474-475 803 1066 1926 2123 2323 2387 2850-2851 2915 2982-2983 3247 3312 3378-3379 3574-3575 3774 4171}}
  {input 945 table_fill_entries {276-277 1198-1199 2122 2518 2782 3838}}
  {input 1055 table_fill_entries {22-26 28-40 42-52 55-58 60 62 93 96-97 107 119-120 125 127 129 154 156-157 160-163 165-167 169-171 174-178 181 184 187 190 192 194 221 224-225 228-230 234 238-239 245-246 248-249 251-252 254-255 257 259 261 286-290 292 294-296 299-302 304-306 308 310-315 317 319 322 324-325 327 357 359 363-364 369 373 375 382 384 389 392 418-422 424 426-428 430-445 449 451-454 456-457 459 489 491 495 512-514 516 521 524 550-554 556-557 560-564 566-567 569-581 583-584 586 588-589 591 648 682-683 685-686 688 692-696 698-699 702-703 705-713 715-716 718 720-721 723 750 755 767 770 774 780 814-818 820-828 830-831 833-845 847-848 850 852-853 855 912 946-950 952-960 962-963 965-967 969-971 973 975-977 979-980 982 984-985 987 1034 1040 1044 1078-1119 1210-1211 1213-1214 1216-1221 1223-1232 1235-1238 1241-1243 1245 1249-1250 1278 1281 1288 1300 1305-1306 1310 1312-1314 1317 1342-1364 1366-1370 1372-1377 1380-1382 1431 1437 1444-1445 1449 1474-1475 1477-1493 1495-1497 1499-1507 1509-1512 1514-1515 1542 1560 1564 1574 1579 1606-1629 1631-1647 1696 1738 1740-1742 1744 1747 1749 1751-1752 1754-1755 1757 1759-1761 1763-1770 1773-1774 1776-1779 1805 1809 1811-1812 1814 1816 1819 1822 1824 1828 1837-1838 1841 1870-1874 1876-1906 1908-1911 1941 1973 2002-2034 2037-2043 2101-2102 2134-2138 2140-2141 2144-2152 2154-2161 2163 2167-2170 2172-2175 2205 2219 2228 2230-2232 2237 2266-2270 2272-2273 2276-2283 2286-2291 2293 2295 2299 2302 2304-2307 2337 2350-2351 2360 2362-2364 2366-2367 2369 2398-2402 2404 2406-2407 2410-2423 2425 2427 2429 2431-2432 2434 2436 2438 2469 2471 2474-2475 2490 2492 2494 2496 2501 2503 2505 2530-2534 2536 2540 2542-2557 2559 2561 2563-2566 2568 2601 2603-2605 2607 2624 2626 2628 2633 2635-2637 2662-2666 2668-2669 2672-2676 2678-2679 2681-2687 2689-2693 2695-2696 2698 2700-2701 2703 2760 2794-2798 2800-2801 2804-2806 2808 2810-2811 2813-2819 2821-2825 2827-2828 2830 2832-2833 2835 2873 2892 2926-2930 2932-2940 2942-2943 2945-2957 2959-2960 2962 2964-2965 2967 3024 3058-3062 3064-3072 3074-3075 3077-3089 3091-3092 3094 3096-3097 3099 3156 3190-3231 3322-3341 3343 3345-3346 3348-3353 3356-3358 3360-3361 3363 3408 3410 3413 3420-3421 3425 3428 3454-3478 3480-3485 3487-3490 3492-3493 3495 3545 3552 3557 3560 3586-3605 3607-3618 3620-3624 3626-3627 3672 3685 3691 3718-3741 3743-3759 3808 3850 3854-3859 3861 3863-3864 3866-3867 3869 3871-3873 3876-3878 3880-3881 3883-3886 3888 3890-3891 3917-3919 3926 3928 3931 3934 3936 3940-3941 3945 3948 3953 3955 3982-4004 4006-4018 4020-4023 4071 4085 4114-4118 4120-4139 4141-4146 4148-4153 4155 4185 4206 4213 4220}}
  {input 1060 table_fill_entries {8 27 41 53-54 59 61 63 74 88-92 94-95 98-106 108-118 121-124 126 128 140 155 158-159 164 168 172-173 179-180 182-183 185-186 188-189 191 193 195 206 220 222-223 226-227 231-233 235-237 240-244 247 250 253 256 258 260 272 291 293 297-298 303 307 309 316 318 320-321 323 326 338 352-356 358 360-362 365-368 370-372 374 376-381 383 385-388 390-391 393 404 423 425 429 446-448 450 455 458 470 484-488 490 492-494 496-511 515 517-520 522-523 525 536 555 558-559 565 568 582 585 587 590 602 616-647 649-657 668 684 687 689-691 697 700-701 704 714 717 719 722 734 748-749 751-754 756-766 768-769 771-773 775-779 781-789 800 819 829 832 846 849 851 854 866 880-911 913-921 932 951 961 964 968 972 974 978 981 983 986 998 1012-1033 1035-1039 1041-1043 1045-1053 1064 1130 1144-1185 1196 1212 1215 1222 1233-1234 1239-1240 1244 1246-1248 1251 1262 1276-1277 1279-1280 1282-1287 1289-1299 1301-1304 1307-1309 1311 1315-1316 1328 1365 1371 1378-1379 1383 1394 1408-1430 1432-1436 1438-1443 1446-1448 1460 1476 1494 1498 1508 1513 1526 1540-1541 1543-1559 1561-1563 1565-1573 1575-1578 1580-1581 1592 1630 1658 1672-1695 1697-1713 1724 1739 1743 1745-1746 1748 1750 1753 1756 1758 1762 1771-1772 1775 1790 1804 1806-1808 1810 1813 1815 1817-1818 1820-1821 1823 1825-1827 1829-1836 1839-1840 1842-1845 1856 1875 1907 1922 1936-1940 1942-1972 1974-1977 1988 2035-2036 2054 2068-2100 2103-2109 2120 2139 2142-2143 2153 2162 2164-2166 2171 2186 2200-2204 2206-2218 2220-2227 2229 2233-2236 2238-2241 2252 2271 2274-2275 2284-2285 2292 2294 2296-2298 2300-2301 2303 2318 2332-2336 2338-2349 2352-2359 2361 2365 2368 2370-2373 2384 2403 2405 2408-2409 2424 2426 2428 2430 2433 2435 2437 2439 2450 2464-2468 2470 2472-2473 2476-2489 2491 2493 2495 2497-2500 2502 2504 2516 2535 2537-2539 2541 2558 2560 2562 2567 2569-2571 2582 2596-2600 2602 2606 2608-2623 2625 2627 2629-2632 2634 2648 2667 2670-2671 2677 2680 2688 2694 2697 2699 2702 2714 2728-2759 2761-2769 2780 2799 2802-2803 2807 2809 2812 2820 2826 2829 2831 2834 2846 2860-2872 2874-2891 2893-2901 2912 2931 2941 2944 2958 2961 2963 2966 2978 2992-3023 3025-3033 3044 3063 3073 3076 3090 3093 3095 3098 3110 3124-3155 3157-3165 3176 3242 3256-3297 3308 3342 3344 3347 3354-3355 3359 3362 3374 3388-3407 3409 3411-3412 3414-3419 3422-3424 3426-3427 3429 3440 3479 3486 3491 3494 3506 3520-3544 3546-3551 3553-3556 3558-3559 3561 3572 3606 3619 3625 3638 3652-3671 3673-3684 3686-3690 3692-3693 3704 3742 3770 3784-3807 3809-3825 3836 3851-3853 3860 3862 3865 3868 3870 3874-3875 3879 3882 3887 3889 3902 3916 3920-3925 3927 3929-3930 3932-3933 3935 3937-3939 3942-3944 3946-3947 3949-3952 3954 3956-3957 3968 4005 4019 4034 4048-4070 4072-4084 4086-4089 4100 4119 4140 4147 4154 4166 4180-4184 4186-4205 4207-4212 4214-4219 4221}}
  {input 445 target_fill_data_f2 {17}}
  {input 700 target_fill_data_f2 {0-3}}
  {input 705 target_fill_data_f2 {4}}
  {input 1130 target_fill_data_f2 {5-16}}
}
dict set part_port_budgets sfl_mshr_read_queue {
  {input 1170 axi_mshr_read_req_ready {}}
  {output 815 mshr_axi_read_req {9 17 20 25 30 43 47}}
  {output 820 mshr_axi_read_req {42 44-46}}
  {output 825 mshr_axi_read_req {0-8 10-16 18-19 21-24 26-29 31-41}}
  {output 1095 mshr_axi_read_req_valid {}}
  {input 920 pipe_mshr_cmd_p3 {17}}
  {input 950 pipe_mshr_cmd_p3 {49 53 65 69 71}}
  {input 955 pipe_mshr_cmd_p3 {40-44 48 51-52 54-55 58-59 61-63 70 72}}
  {input 960 pipe_mshr_cmd_p3 {33 35 39 47 67-68}}
  {input 965 pipe_mshr_cmd_p3 {31-32 34 36-38 45-46 50 56-57 60 64 66}}
  {input 990 pipe_mshr_cmd_p3 {30}}
  {input 1010 pipe_mshr_cmd_p3 {23 28}}
  {input 1020 pipe_mshr_cmd_p3 {24-27 29}}
  {input 1030 pipe_mshr_cmd_p3 {0-4}}
  {input 1035 pipe_mshr_cmd_p3 {5-16}}
  {input 1245 pipe_mshr_cmd_p3 {79}}
  {input 1250 pipe_mshr_cmd_p3 {80}}
  {input 1260 pipe_mshr_cmd_p3 {74}}
  {input 1265 pipe_mshr_cmd_p3 {73}}
  {input 1270 pipe_mshr_cmd_p3 {77-78}}
  {input 1290 pipe_mshr_cmd_p3 {18}}
  {input 1300 pipe_mshr_cmd_p3 {76}}
  {input 1305 pipe_mshr_cmd_p3 {75}}
  {input 1320 pipe_mshr_cmd_p3 {21-22}}
  {input 1325 pipe_mshr_cmd_p3 {19}}
  {input 1330 pipe_mshr_cmd_p3 {20}}
}
dict set part_port_budgets sfl_mshr_table {
  {input 560 axi_table_accept {0-6}}
  {input 1155 fill_table_claim_f0 {3}}
  {input 1160 fill_table_claim_f0 {0-1}}
  {input 1190 fill_table_claim_f0 {2}}
  {input 1195 fill_table_claim_f0 {4}}
  {input 1215 fill_table_claim_f0 {5}}
  {input 1570 fill_table_claim_f0 {6}}
  {input 925 fill_table_release_f5 {6}}
  {input 965 fill_table_release_f5 {3-4}}
  {input 970 fill_table_release_f5 {0-1 5}}
  {input 975 fill_table_release_f5 {2}}
  {input 915 fill_table_write_f3 {0-1 3}}
  {input 940 fill_table_write_f3 {2}}
  {input 945 fill_table_write_f3 {4-5}}
  {input 1405 fill_table_write_f3 {6}}
  {output 1030 mshr_any_free {}}
  {output 1555 mshr_pipe_free_count {0}}
  {output 1565 mshr_pipe_free_count {3}}
  {output 1570 mshr_pipe_free_count {2}}
  {output 1590 mshr_pipe_free_count {1 4-5}}
  {output 1600 mshr_pipe_free_count {6}}
  {output 1085 mshr_pipe_free_index {2}}
  {output 1100 mshr_pipe_free_index {1}}
  {output 1115 mshr_pipe_free_index {0}}
  {output 1195 mshr_pipe_free_index {3}}
  {output 1200 mshr_pipe_free_index {5}}
  {output 1230 mshr_pipe_free_index {4}}
  {output 1475 mshr_pipe_join_ok_p3 {}}
  {output 405 mshr_pipe_lookup_p1 {2 4 9 22}}
  {output 410 mshr_pipe_lookup_p1 {0-1 3 5-6 8 11-12 14}}
  {output 415 mshr_pipe_lookup_p1 {7 10 13 15}}
  {output 445 mshr_pipe_lookup_p1 {20}}
  {output 475 mshr_pipe_lookup_p1 {21}}
  {output 500 mshr_pipe_lookup_p1 {19}}
  {output 575 mshr_pipe_lookup_p1 {18}}
  {output 600 mshr_pipe_lookup_p1 {17}}
  {output 635 mshr_pipe_lookup_p1 {16}}
  {input 720 pipe_mshr_check_p2 {45}}
  {input 740 pipe_mshr_check_p2 {43}}
  {input 765 pipe_mshr_check_p2 {48}}
  {input 810 pipe_mshr_check_p2 {44}}
  {input 815 pipe_mshr_check_p2 {46}}
  {input 865 pipe_mshr_check_p2 {47}}
  {input 910 pipe_mshr_check_p2 {27}}
  {input 920 pipe_mshr_check_p2 {17 40}}
  {input 925 pipe_mshr_check_p2 {3 5 7 14 20 38}}
  {input 930 pipe_mshr_check_p2 {8 19 21 29 31 37 39}}
  {input 935 pipe_mshr_check_p2 {9}}
  {input 940 pipe_mshr_check_p2 {23 35}}
  {input 945 pipe_mshr_check_p2 {25-26}}
  {input 950 pipe_mshr_check_p2 {6 22 41}}
  {input 960 pipe_mshr_check_p2 {2 10-13 15-16 18 28 30 32-34 36 42}}
  {input 975 pipe_mshr_check_p2 {0}}
  {input 980 pipe_mshr_check_p2 {4}}
  {input 985 pipe_mshr_check_p2 {1 24}}
  {input 1075 pipe_mshr_check_p2 {50}}
  {input 1385 pipe_mshr_check_p2 {49}}
  {input 920 pipe_mshr_cmd_p3 {17}}
  {input 950 pipe_mshr_cmd_p3 {49 53 65 69 71}}
  {input 955 pipe_mshr_cmd_p3 {40-44 48 51-52 54-55 58-59 61-63 70 72}}
  {input 960 pipe_mshr_cmd_p3 {33 35 39 47 67-68}}
  {input 965 pipe_mshr_cmd_p3 {31-32 34 36-38 45-46 50 56-57 60 64 66}}
  {input 990 pipe_mshr_cmd_p3 {30}}
  {input 1010 pipe_mshr_cmd_p3 {23 28}}
  {input 1020 pipe_mshr_cmd_p3 {24-27 29}}
  {input 1030 pipe_mshr_cmd_p3 {0-4}}
  {input 1035 pipe_mshr_cmd_p3 {5-16}}
  {input 1245 pipe_mshr_cmd_p3 {79}}
  {input 1250 pipe_mshr_cmd_p3 {80}}
  {input 1260 pipe_mshr_cmd_p3 {74}}
  {input 1265 pipe_mshr_cmd_p3 {73}}
  {input 1270 pipe_mshr_cmd_p3 {77-78}}
  {input 1290 pipe_mshr_cmd_p3 {18}}
  {input 1300 pipe_mshr_cmd_p3 {76}}
  {input 1305 pipe_mshr_cmd_p3 {75}}
  {input 1320 pipe_mshr_cmd_p3 {21-22}}
  {input 1325 pipe_mshr_cmd_p3 {19}}
  {input 1330 pipe_mshr_cmd_p3 {20}}
  {input 410 pipe_mshr_lookup_p1 {4}}
  {input 420 pipe_mshr_lookup_p1 {1 3 5 7}}
  {input 425 pipe_mshr_lookup_p1 {0}}
  {input 430 pipe_mshr_lookup_p1 {51}}
  {input 435 pipe_mshr_lookup_p1 {2 6 50 52-53}}
  {input 465 pipe_mshr_lookup_p1 {54}}
  {input 470 pipe_mshr_lookup_p1 {9}}
  {input 475 pipe_mshr_lookup_p1 {8}}
  {input 505 pipe_mshr_lookup_p1 {15 17 20 23 25-26 30 43 46 48}}
  {input 510 pipe_mshr_lookup_p1 {11-13 19 21 24 28-29 42 45 47}}
  {input 515 pipe_mshr_lookup_p1 {10 18 22 27 31-32 36 38-39 44 49}}
  {input 520 pipe_mshr_lookup_p1 {16 37}}
  {input 525 pipe_mshr_lookup_p1 {14 34 41}}
  {input 530 pipe_mshr_lookup_p1 {33 35 40}}
  {input 705 pipe_mshr_lookup_p1 {55}}
  {output 920 table_fill_entries {8 27 41 53-54 59 61 63 74 88-92 94-95 98-106 108-118 121-124 126 128 140 155 158-159 164 168 172-173 179-180 182-183 185-186 188-189 191 193 195 206 220 222-223 226-227 231-233 235-237 240-244 247 250 253 256 258 260 272 291 293 297-298 303 307 309 316 318 320-321 323 326 338 352-356 358 360-362 365-368 370-372 374 376-381 383 385-388 390-391 393 404 423 425 429 446-448 450 455 458 470 484-488 490 492-494 496-511 515 517-520 522-523 525 536 555 558-559 565 568 582 585 587 590 602 616-647 649-657 668 684 687 689-691 697 700-701 704 714 717 719 722 734 748-749 751-754 756-766 768-769 771-773 775-779 781-789 800 819 829 832 846 849 851 854 866 880-911 913-921 932 951 961 964 968 972 974 978 981 983 986 998 1012-1033 1035-1039 1041-1043 1045-1053 1064 1130 1144-1185 1196 1212 1215 1222 1233-1234 1239-1240 1244 1246-1248 1251 1262 1276-1277 1279-1280 1282-1287 1289-1299 1301-1304 1307-1309 1311 1315-1316 1328 1365 1371 1378-1379 1383 1394 1408-1430 1432-1436 1438-1443 1446-1448 1460 1476 1494 1498 1508 1513 1526 1540-1541 1543-1559 1561-1563 1565-1573 1575-1578 1580-1581 1592 1630 1658 1672-1695 1697-1713 1724 1739 1743 1745-1746 1748 1750 1753 1756 1758 1762 1771-1772 1775 1790 1804 1806-1808 1810 1813 1815 1817-1818 1820-1821 1823 1825-1827 1829-1836 1839-1840 1842-1845 1856 1875 1907 1922 1936-1940 1942-1972 1974-1977 1988 2035-2036 2054 2068-2100 2103-2109 2120 2139 2142-2143 2153 2162 2164-2166 2171 2186 2200-2204 2206-2218 2220-2227 2229 2233-2236 2238-2241 2252 2271 2274-2275 2284-2285 2292 2294 2296-2298 2300-2301 2303 2318 2332-2336 2338-2349 2352-2359 2361 2365 2368 2370-2373 2384 2403 2405 2408-2409 2424 2426 2428 2430 2433 2435 2437 2439 2450 2464-2468 2470 2472-2473 2476-2489 2491 2493 2495 2497-2500 2502 2504 2516 2535 2537-2539 2541 2558 2560 2562 2567 2569-2571 2582 2596-2600 2602 2606 2608-2623 2625 2627 2629-2632 2634 2648 2667 2670-2671 2677 2680 2688 2694 2697 2699 2702 2714 2728-2759 2761-2769 2780 2799 2802-2803 2807 2809 2812 2820 2826 2829 2831 2834 2846 2860-2872 2874-2891 2893-2901 2912 2931 2941 2944 2958 2961 2963 2966 2978 2992-3023 3025-3033 3044 3063 3073 3076 3090 3093 3095 3098 3110 3124-3155 3157-3165 3176 3242 3256-3297 3308 3342 3344 3347 3354-3355 3359 3362 3374 3388-3407 3409 3411-3412 3414-3419 3422-3424 3426-3427 3429 3440 3479 3486 3491 3494 3506 3520-3544 3546-3551 3553-3556 3558-3559 3561 3572 3606 3619 3625 3638 3652-3671 3673-3684 3686-3690 3692-3693 3704 3742 3770 3784-3807 3809-3825 3836 3851-3853 3860 3862 3865 3868 3870 3874-3875 3879 3882 3887 3889 3902 3916 3920-3925 3927 3929-3930 3932-3933 3935 3937-3939 3942-3944 3946-3947 3949-3952 3954 3956-3957 3968 4005 4019 4034 4048-4070 4072-4084 4086-4089 4100 4119 4140 4147 4154 4166 4180-4184 4186-4205 4207-4212 4214-4219 4221}}
  {output 925 table_fill_entries {22-26 28-40 42-52 55-58 60 62 93 96-97 107 119-120 125 127 129 154 156-157 160-163 165-167 169-171 174-178 181 184 187 190 192 194 221 224-225 228-230 234 238-239 245-246 248-249 251-252 254-255 257 259 261 286-290 292 294-296 299-302 304-306 308 310-315 317 319 322 324-325 327 357 359 363-364 369 373 375 382 384 389 392 418-422 424 426-428 430-445 449 451-454 456-457 459 489 491 495 512-514 516 521 524 550-554 556-557 560-564 566-567 569-581 583-584 586 588-589 591 648 682-683 685-686 688 692-696 698-699 702-703 705-713 715-716 718 720-721 723 750 755 767 770 774 780 814-818 820-828 830-831 833-845 847-848 850 852-853 855 912 946-950 952-960 962-963 965-967 969-971 973 975-977 979-980 982 984-985 987 1034 1040 1044 1078-1119 1210-1211 1213-1214 1216-1221 1223-1232 1235-1238 1241-1243 1245 1249-1250 1278 1281 1288 1300 1305-1306 1310 1312-1314 1317 1342-1364 1366-1370 1372-1377 1380-1382 1431 1437 1444-1445 1449 1474-1475 1477-1493 1495-1497 1499-1507 1509-1512 1514-1515 1542 1560 1564 1574 1579 1606-1629 1631-1647 1696 1738 1740-1742 1744 1747 1749 1751-1752 1754-1755 1757 1759-1761 1763-1770 1773-1774 1776-1779 1805 1809 1811-1812 1814 1816 1819 1822 1824 1828 1837-1838 1841 1870-1874 1876-1906 1908-1911 1941 1973 2002-2034 2037-2043 2101-2102 2134-2138 2140-2141 2144-2152 2154-2161 2163 2167-2170 2172-2175 2205 2219 2228 2230-2232 2237 2266-2270 2272-2273 2276-2283 2286-2291 2293 2295 2299 2302 2304-2307 2337 2350-2351 2360 2362-2364 2366-2367 2369 2398-2402 2404 2406-2407 2410-2423 2425 2427 2429 2431-2432 2434 2436 2438 2469 2471 2474-2475 2490 2492 2494 2496 2501 2503 2505 2530-2534 2536 2540 2542-2557 2559 2561 2563-2566 2568 2601 2603-2605 2607 2624 2626 2628 2633 2635-2637 2662-2666 2668-2669 2672-2676 2678-2679 2681-2687 2689-2693 2695-2696 2698 2700-2701 2703 2760 2794-2798 2800-2801 2804-2806 2808 2810-2811 2813-2819 2821-2825 2827-2828 2830 2832-2833 2835 2873 2892 2926-2930 2932-2940 2942-2943 2945-2957 2959-2960 2962 2964-2965 2967 3024 3058-3062 3064-3072 3074-3075 3077-3089 3091-3092 3094 3096-3097 3099 3156 3190-3231 3322-3341 3343 3345-3346 3348-3353 3356-3358 3360-3361 3363 3408 3410 3413 3420-3421 3425 3428 3454-3478 3480-3485 3487-3490 3492-3493 3495 3545 3552 3557 3560 3586-3605 3607-3618 3620-3624 3626-3627 3672 3685 3691 3718-3741 3743-3759 3808 3850 3854-3859 3861 3863-3864 3866-3867 3869 3871-3873 3876-3878 3880-3881 3883-3886 3888 3890-3891 3917-3919 3926 3928 3931 3934 3936 3940-3941 3945 3948 3953 3955 3982-4004 4006-4018 4020-4023 4071 4085 4114-4118 4120-4139 4141-4146 4148-4153 4155 4185 4206 4213 4220}}
  {output 1035 table_fill_entries {276 1198-1199 2122 2518 2782 3838}}
  {output 1040 table_fill_entries {277 474-475 803 2387 2850-2851 2915 2982-2983 3247 3312 3378-3379 3574-3575 4171}}
  {output 1045 table_fill_entries {343 408-409 605 802 804-805 936-937 1066-1067 1330-1331 1594-1595 1726-1727 1858-1859 1861 1926-1927 1990-1991 2058 2123 2190 2254-2255 2322-2323 2386 2389 2454 2519 2650-2651 2783 2914 2916-2917 3046-3047 3180-3181 3246 3313 3642 3774 3839 3904-3905 3972-3973 4038}}
  {output 1050 table_fill_entries {78-79 208-209 211 604 606 673 1002-1003 1135 1266-1267 1462-1464 1530-1531 1662-1663 1795 2191 2455 3048 3114-3115 3311 3442-3444 3576 3643 3706 3970-3971 4039 4170}}
  {output 1055 table_fill_entries {4 10-13 76-77 136-137 142-145 210 268-269 274-275 342 400-401 406-407 532-533 538-541 664 670-672 738 796-797 870 928-929 934-935 1060-1061 1068-1069 1192-1193 1200-1201 1324-1325 1332-1333 1397-1399 1456-1457 1465 1588-1589 1596-1597 1720-1721 1728-1729 1852-1853 1860 1924 1984-1985 1992-1993 2116-2117 2124-2125 2188 2248 2256-2257 2380-2381 2388 2452-2453 2512-2513 2520-2521 2584-2585 2644 2652-2653 2718 2776 2784-2785 2908-2909 2980-2981 3040 3049 3172-3173 3178-3179 3244-3245 3304-3305 3310 3376-3377 3436-3437 3445 3508-3510 3568-3569 3577 3640-3641 3700-3701 3707-3709 3772-3773 3832 3840-3841 3964-3965 4036-4037 4096-4097 4102-4105 4168-4169}}
  {output 1060 table_fill_entries {5 14-20 70-71 75 138 141 202-203 270 278-284 334-335 339-341 402 410-416 466-467 472-473 534 598-599 603 607 665-666 730-731 735-737 739 798 801 806-812 862-863 867-869 871 930 994-995 999-1001 1062 1070-1076 1126-1127 1131-1134 1194 1202-1208 1258-1259 1263-1265 1326 1334-1340 1390-1391 1395-1396 1458 1466-1472 1522-1523 1527-1529 1590 1598-1604 1654-1655 1659-1661 1722 1786-1787 1792-1794 1854 1862-1868 1918-1919 1923 1925 1986 1994-2000 2050-2051 2055-2057 2059 2118 2126-2132 2182-2183 2187 2189 2249-2250 2253 2258-2264 2314-2315 2320-2321 2382 2385 2390-2396 2446-2447 2451 2514 2522-2528 2578-2579 2583 2586-2587 2645-2646 2654-2660 2710-2711 2715-2717 2719 2777-2778 2786-2792 2842-2843 2848-2849 2910 2918-2924 2974-2975 2979 3041-3042 3050-3056 3106-3107 3111-3113 3174 3182-3188 3238-3239 3243 3306 3314-3320 3370-3371 3375 3438 3446-3452 3502-3504 3511 3570 3573 3578-3584 3634-3635 3639 3702 3710-3716 3766-3767 3771 3775 3833-3834 3842-3848 3898-3899 3903 3906-3907 3966 3974-3980 4030-4031 4098 4106-4112 4162-4163 4167}}
  {output 1065 table_fill_entries {6-7 9 21 72 80-87 139 146-153 204 207 212-219 271 273 285 336 344-351 403 405 417 468 471 476-483 535 537 542-549 600 608-615 667 669 674-681 732 740-746 799 813 864 872-879 931 933 938-945 996 1004-1011 1063 1065 1077 1128 1136-1143 1195 1197 1209 1260 1268-1275 1327 1329 1341 1392-1393 1400-1407 1459 1461 1473 1524 1532-1539 1591 1593 1605 1656 1664-1671 1723 1725 1730-1737 1788 1791 1796-1803 1855 1857 1869 1920 1928-1935 1987 1989 2001 2052 2060-2067 2119 2121 2133 2184 2192-2199 2251 2265 2316 2324-2330 2383 2397 2448 2456-2463 2515 2517 2529 2580 2588-2595 2647 2649 2661 2712 2720-2726 2779 2781 2793 2844 2847 2852-2858 2911 2913 2925 2976 2984-2991 3043 3045 3057 3108 3116-3122 3175 3177 3189 3240 3248-3255 3307 3309 3321 3372 3380-3387 3439 3441 3453 3507 3512-3519 3571 3585 3636 3644-3651 3703 3705 3717 3768 3776-3783 3835 3837 3849 3900 3908-3914 3967 3969 3981 4032 4035 4040-4047 4099 4101 4113 4164 4172-4179}}
  {output 1070 table_fill_entries {73 205 337 469 601 733 747 865 997 1129 1261 1525 1657 1789 1921 2053 2185 2317 2319 2331 2449 2581 2713 2727 2845 2859 2977 3109 3123 3241 3373 3505 3637 3769 3901 3915 4033 4165}}
  {output 1335 table_fill_entries {2046}}
  {output 1340 table_fill_entries {66 1122}}
  {output 1345 table_fill_entries {726 858 1650 1914}}
  {output 1350 table_fill_entries {0 198 330 462 1584 1716 1980}}
  {output 1355 table_fill_entries {1056 1254 1386 1518}}
  {output 1360 table_fill_entries {528 594 660 792 924 1848}}
  {output 1365 table_fill_entries {132 264 396 529 595 661 727 793 859 990-991 1188 1782}}
  {output 1370 table_fill_entries {925 1320 1452 2112 2178 2244 2310 2376 2442 2508 2574 2640 2706 2772 2838 2904 2970 3036 3102 3168 3300 3432 3498 3564 3630 3696 3828 3960 4092}}
  {output 1375 table_fill_entries {1189 1453 1519 1585 1717 1849 1981 3234 3366 3762 3894 4026 4093 4158}}
  {output 1380 table_fill_entries {133 199 397 463 1255 1651 1783 1915 2047 3697 3895 4027 4159}}
  {output 1385 table_fill_entries {2113 2179 2245 2311 2377 2443 2509 2575 2641 2707 2773 2839 2905 2971 3037 3103 3169 3235 3301 3367 3433 3499 3565 3631 3763 3829 3961}}
  {output 1390 table_fill_entries {1 135 265 267 399 795 927 1057 1123 1191 1321 1323 1387 1455 1851 1983 2379 2511 3039 3496 3562 3567 3963}}
  {output 1395 table_fill_entries {3 67 69 134 201 266 331 333 398 465 530-531 597 662-663 729 794 861 926 1059 1125 1257 1322 1389 1454 1521 1587 1653 1719 1785 1850 1917 1982 2114-2115 2181 2246-2247 2374 2378 2440 2445 2506 2510 2577 2642-2643 2709 2774-2775 2841 2902 2907 2968 2973 3038 3170-3171 3303 3364 3369 3430 3435 3497 3501 3563 3566 3628 3694 3699 3765 3830-3831 3892 3958 3962 4024 4090 4095 4161}}
  {output 1400 table_fill_entries {68 200 262 328 332 464 596 728 790 860 922 993 1124 1190 1256 1384 1388 1450 1520 1586 1652 1718 1784 1916 2049 2180 2308 2313 2444 2507 2576 2708 2836 2840 2903 2906 2972 3034 3105 3237 3368 3431 3500 3633 3764 3897 3959 4029 4160}}
  {output 1405 table_fill_entries {2 196 394 724 856 923 1058 1318 1451 2309 2312 2375 2441 2837 2969 3035 3104 3302 3365 3434 3629 3632 3695 3698 3893 4025 4028 4091 4094 4156 4222}}
  {output 1410 table_fill_entries {197 263 329 395 725 791 857 992 1252 1385 1516 1582 1780 2048 2242 2572 2638 2704 2770 3100 3166 3236 3298 3760 3826 3896 4223}}
  {output 1415 table_fill_entries {130 460 592 658 988 1054 1253 1319 1583 1846 1912 1978 2177 2243 2573 2639 2771 3101 3167 3232-3233 3299 3827 4157}}
  {output 1420 table_fill_entries {64-65 131 526 659 989 1055 1120 1186 1517 1781 1913 1979 2176 2705 3761}}
  {output 1425 table_fill_entries {461 593 1121 1187 1648 1714 1847 2044 2110}}
  {output 1430 table_fill_entries {527 1649 1715 2111}}
  {output 1435 table_fill_entries {2045}}
  {output 1000 table_target_slots {173 176 182}}
  {output 1005 table_target_slots {98 107 113 116 119 131 137 140 161 164 170 179 185 188 191}}
  {output 1010 table_target_slots {48-49 51-52 54-55 57-58 60 63-64 66-67 69 72-73 75 78-79 81-82 84-85 87 90 101 104 110 122 125 128 143 146 155 158 167}}
  {output 1015 table_target_slots {61 70 76 88 91 93-94 134 149 152}}
  {output 1020 table_target_slots {144-145 150-151 153 156-157 159 162-163 174 180}}
  {output 1025 table_target_slots {2 8 11 14 20 26 29 32 35 38 41 44 62 68 74 80 86 92 147-148 154 160 165-166 168-169 171-172 175 177-178 181 183-184 186-187 189-190}}
  {output 1030 table_target_slots {5 17 23 47 50 53 56 59 65 71 77 83 89 95}}
  {output 1035 table_target_slots {6 18 24 30 36-37 42 96 102 108 114 138}}
  {output 1040 table_target_slots {0-1 3 7 9-10 12-13 15 19 21-22 25 27-28 31 33-34 39-40 43 45-46 97 99 103 109 111 115 117 120-121 126-127 129 132-133 135 139}}
  {output 1045 table_target_slots {4 16 100 105-106 112 118 123-124 130 136 141-142}}
}
dict set part_port_budgets sfl_mshr_targets {
  {input 985 fill_target_read_addr_f1 {7}}
  {input 990 fill_target_read_addr_f1 {8}}
  {input 1005 fill_target_read_addr_f1 {3-6}}
  {input 1020 fill_target_read_addr_f1 {2}}
  {input 1025 fill_target_read_addr_f1 {1}}
  {input 1040 fill_target_read_addr_f1 {0}}
  {input 1570 fill_target_read_en_f1 {}}
  {input 920 pipe_mshr_cmd_p3 {17}}
  {input 950 pipe_mshr_cmd_p3 {49 53 65 69 71}}
  {input 955 pipe_mshr_cmd_p3 {40-44 48 51-52 54-55 58-59 61-63 70 72}}
  {input 960 pipe_mshr_cmd_p3 {33 35 39 47 67-68}}
  {input 965 pipe_mshr_cmd_p3 {31-32 34 36-38 45-46 50 56-57 60 64 66}}
  {input 990 pipe_mshr_cmd_p3 {30}}
  {input 1010 pipe_mshr_cmd_p3 {23 28}}
  {input 1020 pipe_mshr_cmd_p3 {24-27 29}}
  {input 1030 pipe_mshr_cmd_p3 {0-4}}
  {input 1035 pipe_mshr_cmd_p3 {5-16}}
  {input 1245 pipe_mshr_cmd_p3 {79}}
  {input 1250 pipe_mshr_cmd_p3 {80}}
  {input 1260 pipe_mshr_cmd_p3 {74}}
  {input 1265 pipe_mshr_cmd_p3 {73}}
  {input 1270 pipe_mshr_cmd_p3 {77-78}}
  {input 1290 pipe_mshr_cmd_p3 {18}}
  {input 1300 pipe_mshr_cmd_p3 {76}}
  {input 1305 pipe_mshr_cmd_p3 {75}}
  {input 1320 pipe_mshr_cmd_p3 {21-22}}
  {input 1325 pipe_mshr_cmd_p3 {19}}
  {input 1330 pipe_mshr_cmd_p3 {20}}
  {input 935 table_target_slots {4 16 124 130 136}}
  {input 940 table_target_slots {0-1 3 7 9-10 13 15 19 21-22 27-28 33-34 39-40 45-46 97 99-100 103 105-106 109 111-112 115 117-118 120-121 123 126-127 129 132-133 135 139 141-142}}
  {input 945 table_target_slots {6 12 18 24-25 30-31 36-37 42-43 96 102 108 114 138}}
  {input 950 table_target_slots {5 17 50 53 59 65 71 77 89 95}}
  {input 955 table_target_slots {2 8 11 14 20 23 29 32 35 41 47 56 62 68 74 80 83 86 92 147-148 154 160 165-166 171-172 177-178 181 183-184 189-190}}
  {input 960 table_target_slots {26 38 44 144-145 150-151 153 156-157 159 162-163 168-169 174-175 180 186-187}}
  {input 965 table_target_slots {88 93-94 134 152}}
  {input 970 table_target_slots {48-49 52 55 57-58 60-61 63-64 66-67 69-70 72-73 75-76 78-79 81-82 84-85 87 90-91 101 104 110 125 128 143 149 158 167}}
  {input 975 table_target_slots {51 54 98 107 113 119 122 131 137 140 146 155 161 164 185 188 191}}
  {input 980 table_target_slots {116 170 173 176 179 182}}
  {output 850 target_fill_data_f2 {5-16}}
  {output 1275 target_fill_data_f2 {4}}
  {output 1280 target_fill_data_f2 {0-3}}
  {output 1535 target_fill_data_f2 {17}}
}
# END GENERATED PART BUDGETS sfl_mshr
# BEGIN GENERATED PART BUDGETS sfl_ingress
# Written by syn/port_budget.py --parent sfl_ingress from the synthesized port timing
# of its parts and its own budgets above, with 100 ps of route between parts.
dict set part_port_budgets sfl_ingress_issue {
  {output 705 ingress_pipe_op_p0 {64}}
  {output 735 ingress_pipe_op_p0 {59-63 65-68 72-77 82-93}}
  {output 750 ingress_pipe_op_p0 {69-71}}
  {output 860 ingress_pipe_op_p0 {140 142}}
  {output 875 ingress_pipe_op_p0 {143}}
  {output 885 ingress_pipe_op_p0 {54-55}}
  {output 890 ingress_pipe_op_p0 {141}}
  {output 895 ingress_pipe_op_p0 {144}}
  {output 910 ingress_pipe_op_p0 {3}}
  {output 915 ingress_pipe_op_p0 {28-51 53 139}}
  {output 920 ingress_pipe_op_p0 {52}}
  {output 930 ingress_pipe_op_p0 {0-2}}
  {output 975 ingress_pipe_op_p0 {78-81 110-111 118-133 135}}
  {output 980 ingress_pipe_op_p0 {112-117 134 136-137}}
  {output 995 ingress_pipe_op_p0 {138}}
  {output 1025 ingress_pipe_op_p0 {101 109}}
  {output 1035 ingress_pipe_op_p0 {94-100 102-108}}
  {output 1190 ingress_pipe_op_p0 {11}}
  {output 1200 ingress_pipe_op_p0 {8-10}}
  {output 1220 ingress_pipe_op_p0 {4-7}}
  {output 1225 ingress_pipe_op_p0 {19}}
  {output 1230 ingress_pipe_op_p0 {27}}
  {output 1235 ingress_pipe_op_p0 {12-18}}
  {output 1240 ingress_pipe_op_p0 {20-26 57}}
  {output 1245 ingress_pipe_op_p0 {56}}
  {output 1285 ingress_pipe_op_p0 {58 145}}
  {output 1295 ingress_pipe_op_p0 {146}}
  {input 995 ingress_table_accept {}}
  {output 400 issue_table_pick {4 6 12 15 21 28 30}}
  {output 405 issue_table_pick {0 5 7 11 13-14 17 25 27 31}}
  {output 410 issue_table_pick {1 9-10 20 23-24 26 29}}
  {output 415 issue_table_pick {3 8 16 18-19 22}}
  {output 420 issue_table_pick {2}}
  {input 560 lock_issue_maint_taken {}}
  {input 745 lock_issue_maint_wins {}}
  {input 605 maint_ingress_op {58}}
  {input 655 maint_ingress_op {19 27}}
  {input 660 maint_ingress_op {18 20-21 26 57}}
  {input 665 maint_ingress_op {24}}
  {input 670 maint_ingress_op {56}}
  {input 675 maint_ingress_op {12-13}}
  {input 680 maint_ingress_op {16 22 25}}
  {input 685 maint_ingress_op {23}}
  {input 690 maint_ingress_op {4 11}}
  {input 695 maint_ingress_op {5 8 10 14}}
  {input 700 maint_ingress_op {17}}
  {input 705 maint_ingress_op {15}}
  {input 710 maint_ingress_op {6}}
  {input 715 maint_ingress_op {9}}
  {input 720 maint_ingress_op {7}}
  {input 1090 maint_ingress_op {0-3}}
  {input 1120 maint_ingress_op {28-29 39}}
  {input 1125 maint_ingress_op {30-38 40-47}}
  {input 1135 maint_ingress_op {48-55}}
  {input 880 pipe_ingress_hold {}}
  {input 995 pipe_stall {}}
  {input 645 store_issue_req_p0 {40 44}}
  {input 650 store_issue_req_p0 {35-37 39 43 45-48}}
  {input 655 store_issue_req_p0 {38 41 49}}
  {input 660 store_issue_req_p0 {42 50}}
  {input 670 store_issue_req_p0 {79}}
  {input 675 store_issue_req_p0 {53 57-58 63 66 76}}
  {input 680 store_issue_req_p0 {19-22 51-52 54-55 59-62 64-65 67-69 71-72 74-75 77}}
  {input 685 store_issue_req_p0 {56 70 73 78}}
  {input 790 store_issue_req_p0 {10 12}}
  {input 795 store_issue_req_p0 {4 11 27 31 33-34}}
  {input 800 store_issue_req_p0 {0-3 6-9 13-18 23-26 29-30 32}}
  {input 805 store_issue_req_p0 {28}}
  {input 815 store_issue_req_p0 {5}}
  {input 885 table_ingress_accept_index {3}}
  {input 905 table_ingress_accept_index {4}}
  {input 925 table_ingress_accept_index {2}}
  {input 980 table_ingress_accept_index {1}}
  {input 1055 table_ingress_accept_index {0}}
  {input 940 table_issue_free {5}}
  {input 950 table_issue_free {3}}
  {input 960 table_issue_free {8 14-15}}
  {input 965 table_issue_free {4 18}}
  {input 985 table_issue_free {7}}
  {input 990 table_issue_free {16}}
  {input 995 table_issue_free {26-28}}
  {input 1005 table_issue_free {0}}
  {input 1010 table_issue_free {9-10 22 24}}
  {input 1015 table_issue_free {31}}
  {input 1020 table_issue_free {1}}
  {input 1030 table_issue_free {6 20}}
  {input 1035 table_issue_free {23 25}}
  {input 1040 table_issue_free {17}}
  {input 1045 table_issue_free {21 30}}
  {input 1050 table_issue_free {19 29}}
  {input 1060 table_issue_free {2}}
  {input 1095 table_issue_free {12}}
  {input 1115 table_issue_free {11}}
  {input 1120 table_issue_free {13}}
  {input 910 table_issue_ready {0}}
  {input 915 table_issue_ready {13 16}}
  {input 920 table_issue_ready {1 3 12 28}}
  {input 925 table_issue_ready {6 10 19 25 29 31}}
  {input 930 table_issue_ready {15 18 30}}
  {input 945 table_issue_ready {2 8 20 22 24}}
  {input 950 table_issue_ready {5 11 21}}
  {input 955 table_issue_ready {9 17 23 26}}
  {input 960 table_issue_ready {4 7 14 27}}
  {input 820 table_issue_valid {20}}
  {input 825 table_issue_valid {24 28}}
  {input 830 table_issue_valid {22}}
  {input 835 table_issue_valid {4 18 21 26-27 29-30}}
  {input 840 table_issue_valid {2 6 8 14 23}}
  {input 845 table_issue_valid {0-1 3 5 10 12-13 15 17}}
  {input 850 table_issue_valid {7 9 11 16 19 25}}
  {input 865 table_issue_valid {31}}
}
dict set part_port_budgets sfl_ingress_mesh {
  {output 920 ingress_err_event {88}}
  {output 940 ingress_err_event {86}}
  {output 955 ingress_err_event {43-84}}
  {output 960 ingress_err_event {16-27 85}}
  {output 965 ingress_err_event {32-39 87}}
  {output 990 ingress_err_event {89}}
  {output 1020 ingress_err_event {0-15 28-31 40-42}}
  {output 905 ingress_req_err_event {88}}
  {output 925 ingress_req_err_event {86}}
  {output 960 ingress_req_err_event {8-10 16-27 43-84}}
  {output 1005 ingress_req_err_event {89}}
  {output 1020 ingress_req_err_event {0-7 11-15 28-42 85 87}}
  {input 845 maint_ingress_init_done {}}
  {output 850 mesh_lock_accept_set {5 7}}
  {output 870 mesh_lock_accept_set {4}}
  {output 875 mesh_lock_accept_set {1-3 6}}
  {output 890 mesh_lock_accept_set {0}}
  {input 560 mesh_req_addr {0-41}}
  {input 560 mesh_req_opcode {0-2}}
  {input 560 mesh_req_partition {0-3}}
  {input 560 mesh_req_prefetch {}}
  {input 560 mesh_req_signature {0-11}}
  {input 560 mesh_req_txn_id {0-11}}
  {input 560 mesh_req_valid {}}
  {output 985 mesh_table_accept {}}
  {output 765 mesh_table_accept_data {}}
  {output 840 mesh_table_pair {}}
  {output 885 mesh_table_pair_entry {4}}
  {output 895 mesh_table_pair_entry {3}}
  {output 900 mesh_table_pair_entry {0-2}}
  {output 515 mesh_table_req {0-4}}
  {output 735 mesh_table_req {18}}
  {output 755 mesh_table_req {77-79}}
  {output 760 mesh_table_req {23-34}}
  {output 765 mesh_table_req {6-17 19-22}}
  {output 900 mesh_table_req {5}}
  {output 1180 mesh_table_req {61}}
  {output 1185 mesh_table_req {45 49 56}}
  {output 1190 mesh_table_req {52 72}}
  {output 1195 mesh_table_req {46 51 69 71 74 76}}
  {output 1200 mesh_table_req {50 53-54 57 59-60 62-63 65-68 70 73}}
  {output 1205 mesh_table_req {35 37-39 42 44 47 55 58 64 75}}
  {output 1210 mesh_table_req {36 43}}
  {output 1215 mesh_table_req {40-41 48}}
  {input 560 mesh_wdata_byte_en {0-63}}
  {input 560 mesh_wdata_data {0-511}}
  {input 560 mesh_wdata_poison {0-7}}
  {input 560 mesh_wdata_txn_id {0-11}}
  {input 560 mesh_wdata_valid {}}
  {output 695 mesh_wdb_store {}}
  {output 590 mesh_wdb_store_data {11-70}}
  {output 625 mesh_wdb_store_data {8-10 71}}
  {output 725 mesh_wdb_store_data {0-7 72-583}}
  {output 560 slice_req_credit {}}
  {output 560 slice_wdata_credit {}}
  {input 1005 table_credit_free {}}
  {input 885 table_ingress_accept_index {3}}
  {input 905 table_ingress_accept_index {4}}
  {input 925 table_ingress_accept_index {2}}
  {input 980 table_ingress_accept_index {1}}
  {input 1055 table_ingress_accept_index {0}}
  {input 665 table_ingress_space {}}
  {input 1275 wdb_credit_free_count {1}}
  {input 1455 wdb_credit_free_count {0}}
  {input 695 wdb_ingress_space {}}
  {input 830 wdb_ingress_store_index {1-2}}
  {input 835 wdb_ingress_store_index {4}}
  {input 840 wdb_ingress_store_index {3}}
  {input 875 wdb_ingress_store_index {0}}
}
dict set part_port_budgets sfl_maint_lock {
  {input 1090 ingress_lock_accept_set {0}}
  {input 1105 ingress_lock_accept_set {1-3}}
  {input 1110 ingress_lock_accept_set {4 6}}
  {input 1130 ingress_lock_accept_set {5 7}}
  {output 315 ingress_maint_op_taken {}}
  {input 995 ingress_table_accept {}}
  {input 1560 issue_lock_pick {2}}
  {input 1565 issue_lock_pick {3 16 18}}
  {input 1570 issue_lock_pick {1 8-10 19-20 22-24 26 29}}
  {input 1575 issue_lock_pick {0 5 7 11 13-14 17 25 27 31}}
  {input 1580 issue_lock_pick {4 12 15 28 30}}
  {input 1585 issue_lock_pick {6 21}}
  {output 1235 lock_issue_maint_wins {}}
  {output 1550 lock_table_block {4-5 27}}
  {output 1555 lock_table_block {7 11 14 23}}
  {output 1560 lock_table_block {2 8-9 17 20 22 24 26}}
  {output 1565 lock_table_block {0-1 10 12 21 25}}
  {output 1570 lock_table_block {15}}
  {output 1575 lock_table_block {3 6 13 19 28 30-31}}
  {output 1580 lock_table_block {16 18 29}}
  {input 605 maint_ingress_op {58}}
  {input 655 maint_ingress_op {19 27}}
  {input 660 maint_ingress_op {18 20-21 26 57}}
  {input 665 maint_ingress_op {24}}
  {input 670 maint_ingress_op {56}}
  {input 675 maint_ingress_op {12-13}}
  {input 680 maint_ingress_op {16 22 25}}
  {input 685 maint_ingress_op {23}}
  {input 690 maint_ingress_op {4 11}}
  {input 695 maint_ingress_op {5 8 10 14}}
  {input 700 maint_ingress_op {17}}
  {input 705 maint_ingress_op {15}}
  {input 710 maint_ingress_op {6}}
  {input 715 maint_ingress_op {9}}
  {input 720 maint_ingress_op {7}}
  {input 1090 maint_ingress_op {0-3}}
  {input 1120 maint_ingress_op {28-29 39}}
  {input 1125 maint_ingress_op {30-38 40-47}}
  {input 1135 maint_ingress_op {48-55}}
  {input 745 maint_ingress_op_valid {}}
  {input 880 pipe_ingress_hold {}}
  {input 995 pipe_stall {}}
  {input 885 table_ingress_accept_index {3}}
  {input 905 table_ingress_accept_index {4}}
  {input 925 table_ingress_accept_index {2}}
  {input 980 table_ingress_accept_index {1}}
  {input 1055 table_ingress_accept_index {0}}
  {input 820 table_issue_valid {20}}
  {input 825 table_issue_valid {24 28}}
  {input 830 table_issue_valid {22}}
  {input 835 table_issue_valid {4 18 21 26-27 29-30}}
  {input 840 table_issue_valid {2 6 8 14 23}}
  {input 845 table_issue_valid {0-1 3 5 10 12-13 15 17}}
  {input 850 table_issue_valid {7 9 11 16 19 25}}
  {input 865 table_issue_valid {31}}
  {input 1105 table_lock_any_ready {}}
  {input 970 table_lock_in_flight {16}}
  {input 985 table_lock_in_flight {19 31}}
  {input 1000 table_lock_in_flight {9}}
  {input 1005 table_lock_in_flight {12 24}}
  {input 1015 table_lock_in_flight {3 27}}
  {input 1020 table_lock_in_flight {1 6 17}}
  {input 1025 table_lock_in_flight {2 10 14 26}}
  {input 1030 table_lock_in_flight {25}}
  {input 1040 table_lock_in_flight {0 23}}
  {input 1045 table_lock_in_flight {29}}
  {input 1055 table_lock_in_flight {7 11 13}}
  {input 1060 table_lock_in_flight {15 18 21 28}}
  {input 1065 table_lock_in_flight {5 22}}
  {input 1080 table_lock_in_flight {8}}
  {input 1085 table_lock_in_flight {4 20}}
  {input 1095 table_lock_in_flight {30}}
  {input 815 table_lock_set {0 2 18 22}}
  {input 825 table_lock_set {8 12-13}}
  {input 830 table_lock_set {9 14}}
  {input 835 table_lock_set {15 154 156-157 159 180 246}}
  {input 840 table_lock_set {6 116 144 147 149-152 158 176 181 242}}
  {input 845 table_lock_set {5 7 10 20 64-65 68-71 75 89-95 112 119 179 241}}
  {input 850 table_lock_set {1 3-4 19 23 50 73 77 81 88 117 177 182 186 190 235 240 247}}
  {input 855 table_lock_set {17 21 55 67 72 76 78 113-114 153 155 178 183 187-188 201 212 244}}
  {input 860 table_lock_set {16 48-49 53 61 74 82 84 115 184-185 200 203 207}}
  {input 865 table_lock_set {52 54 56 60 62-63 79 87 118 189 205 210 213-215}}
  {input 870 table_lock_set {86 136-137 142-143 145 232 234 237-238}}
  {input 875 table_lock_set {11 24 51 57 66 85 138 141 191 204 209 211 239}}
  {input 880 table_lock_set {25-26 29 31 139-140 174-175 236 243 245}}
  {input 885 table_lock_set {30 40 43 45-47 83 105 111 121-123 125 127 146 169 172-173 224 228}}
  {input 890 table_lock_set {27-28 42 104 106-110 120 124 126 168 170-171 226-227 229-230}}
  {input 895 table_lock_set {41 44 128 192-197 199 251-255}}
  {input 900 table_lock_set {33-34 36-37 58-59 97-98 100-101 130-133 148 160-162 164 166-167 202 216 218-223 225 233 249-250}}
  {input 905 table_lock_set {32 38-39 80 96 99 102 129 134-135 163 165 206 231}}
  {input 910 table_lock_set {103 198 248}}
  {input 915 table_lock_set {208 217}}
  {input 920 table_lock_set {35}}
}
dict set part_port_budgets sfl_req_store {
  {input 995 ingress_store_accept {}}
  {input 1140 ingress_store_pair {}}
  {input 1080 ingress_store_pair_entry {0}}
  {input 1085 ingress_store_pair_entry {1-3}}
  {input 1095 ingress_store_pair_entry {4}}
  {input 830 ingress_store_pair_wdb {1-2}}
  {input 835 ingress_store_pair_wdb {4}}
  {input 840 ingress_store_pair_wdb {3}}
  {input 875 ingress_store_pair_wdb {0}}
  {input 765 ingress_store_req {40-41 48}}
  {input 770 ingress_store_req {36}}
  {input 775 ingress_store_req {35 37-39 42-44 47 55 58 64 75}}
  {input 780 ingress_store_req {50 53-54 59-60 62-63 65 67-68 70 73}}
  {input 785 ingress_store_req {46 51 57 66 69 71 74}}
  {input 790 ingress_store_req {72 76}}
  {input 795 ingress_store_req {45 49 52 56}}
  {input 800 ingress_store_req {61}}
  {input 1080 ingress_store_req {5}}
  {input 1220 ingress_store_req {6-17 19-34}}
  {input 1225 ingress_store_req {77-79}}
  {input 1245 ingress_store_req {18}}
  {input 1465 ingress_store_req {0-4}}
  {input 1560 issue_store_pick {2}}
  {input 1565 issue_store_pick {3 16 18}}
  {input 1570 issue_store_pick {1 8-10 19-20 22-24 26 29}}
  {input 1575 issue_store_pick {0 5 7 11 13-14 17 25 27 31}}
  {input 1580 issue_store_pick {4 12 15 28 30}}
  {input 1585 issue_store_pick {6 21}}
  {input 880 pipe_ingress_hold {}}
  {input 995 pipe_stall {}}
  {output 1165 store_issue_req_p0 {5}}
  {output 1175 store_issue_req_p0 {28}}
  {output 1180 store_issue_req_p0 {0-3 6-9 13-18 23-25 30 32}}
  {output 1185 store_issue_req_p0 {4 26-27 29 31 33-34}}
  {output 1190 store_issue_req_p0 {10-12}}
  {output 1295 store_issue_req_p0 {70 73}}
  {output 1300 store_issue_req_p0 {19-22 51-52 55-56 59-60 62 64-65 67-69 71-72 74-75 77-78}}
  {output 1305 store_issue_req_p0 {53-54 57-58 61 63 66 76}}
  {output 1310 store_issue_req_p0 {79}}
  {output 1320 store_issue_req_p0 {42 50}}
  {output 1325 store_issue_req_p0 {38 41 49}}
  {output 1330 store_issue_req_p0 {36-37 39 43 46 48}}
  {output 1335 store_issue_req_p0 {35 40 44-45 47}}
  {output 605 store_table_line_hit {13 18}}
  {output 610 store_table_line_hit {23}}
  {output 620 store_table_line_hit {6-7 29}}
  {output 625 store_table_line_hit {1-2 16 19}}
  {output 630 store_table_line_hit {11 17 22 30}}
  {output 635 store_table_line_hit {12 25}}
  {output 640 store_table_line_hit {9 20 26-27}}
  {output 645 store_table_line_hit {0 4}}
  {output 650 store_table_line_hit {8}}
  {output 655 store_table_line_hit {10 14-15 28}}
  {output 660 store_table_line_hit {3 5 24}}
  {output 690 store_table_line_hit {31}}
  {output 700 store_table_line_hit {21}}
  {input 885 table_store_accept_index {3}}
  {input 905 table_store_accept_index {4}}
  {input 925 table_store_accept_index {2}}
  {input 980 table_store_accept_index {1}}
  {input 1055 table_store_accept_index {0}}
}
dict set part_port_budgets sfl_req_table {
  {input 995 ingress_table_accept {}}
  {input 1215 ingress_table_accept_data {}}
  {input 1140 ingress_table_pair {}}
  {input 1080 ingress_table_pair_entry {0}}
  {input 1085 ingress_table_pair_entry {1-3}}
  {input 1095 ingress_table_pair_entry {4}}
  {input 765 ingress_table_req {40-41 48}}
  {input 770 ingress_table_req {36}}
  {input 775 ingress_table_req {35 37-39 42-44 47 55 58 64 75}}
  {input 780 ingress_table_req {50 53-54 59-60 62-63 65 67-68 70 73}}
  {input 785 ingress_table_req {46 51 57 66 69 71 74}}
  {input 790 ingress_table_req {72 76}}
  {input 795 ingress_table_req {45 49 52 56}}
  {input 800 ingress_table_req {61}}
  {input 1080 ingress_table_req {5}}
  {input 1220 ingress_table_req {6-17 19-34}}
  {input 1225 ingress_table_req {77-79}}
  {input 1245 ingress_table_req {18}}
  {input 1465 ingress_table_req {0-4}}
  {input 1560 issue_table_pick {2}}
  {input 1565 issue_table_pick {3 16 18}}
  {input 1570 issue_table_pick {1 8-10 19-20 22-24 26 29}}
  {input 1575 issue_table_pick {0 5 7 11 13-14 17 25 27 31}}
  {input 1580 issue_table_pick {4 12 15 28 30}}
  {input 1585 issue_table_pick {6 21}}
  {input 405 lock_table_block {16 18-19 28-31}}
  {input 410 lock_table_block {3 6 13 15}}
  {input 415 lock_table_block {0-1 10 12 25}}
  {input 420 lock_table_block {2 17 20-21 24 26}}
  {input 425 lock_table_block {7-9 11 14 22-23}}
  {input 430 lock_table_block {4-5 27}}
  {input 845 maint_ingress_init_done {}}
  {input 880 pipe_ingress_hold {}}
  {input 1050 pipe_ingress_outcome_p3 {11-15}}
  {input 1120 pipe_ingress_outcome_p3 {0}}
  {input 1160 pipe_ingress_outcome_p3 {1}}
  {input 1180 pipe_ingress_outcome_p3 {2}}
  {input 1260 pipe_ingress_outcome_p3 {3}}
  {input 1290 pipe_ingress_outcome_p3 {5}}
  {input 1330 pipe_ingress_outcome_p3 {4}}
  {input 1350 pipe_ingress_outcome_p3 {16}}
  {input 1400 pipe_ingress_outcome_p3 {7}}
  {input 1420 pipe_ingress_outcome_p3 {8}}
  {input 1450 pipe_ingress_outcome_p3 {6}}
  {input 1465 pipe_ingress_outcome_p3 {10}}
  {input 1530 pipe_ingress_outcome_p3 {9}}
  {input 995 pipe_stall {}}
  {input 1280 store_table_line_hit {21}}
  {input 1295 store_table_line_hit {31}}
  {input 1320 store_table_line_hit {3 5 24}}
  {input 1325 store_table_line_hit {10 14-15 28}}
  {input 1330 store_table_line_hit {8}}
  {input 1335 store_table_line_hit {0}}
  {input 1340 store_table_line_hit {4 9 26-27}}
  {input 1345 store_table_line_hit {12 20 25}}
  {input 1350 store_table_line_hit {11 17 22 30}}
  {input 1355 store_table_line_hit {2 16 19}}
  {input 1360 store_table_line_hit {1 6-7}}
  {input 1365 store_table_line_hit {29}}
  {input 1370 store_table_line_hit {23}}
  {input 1375 store_table_line_hit {13 18}}
  {output 975 table_credit_free {}}
  {output 925 table_ingress_accept_index {0}}
  {output 1000 table_ingress_accept_index {1}}
  {output 1055 table_ingress_accept_index {2}}
  {output 1075 table_ingress_accept_index {4}}
  {output 1100 table_ingress_accept_index {3}}
  {output 1315 table_ingress_space {}}
  {output 860 table_issue_free {13}}
  {output 865 table_issue_free {11}}
  {output 885 table_issue_free {12}}
  {output 920 table_issue_free {2}}
  {output 930 table_issue_free {29}}
  {output 935 table_issue_free {19}}
  {output 940 table_issue_free {21 30}}
  {output 945 table_issue_free {17 25}}
  {output 950 table_issue_free {6 20 23}}
  {output 960 table_issue_free {1}}
  {output 965 table_issue_free {31}}
  {output 970 table_issue_free {22 24}}
  {output 975 table_issue_free {0 9-10}}
  {output 985 table_issue_free {27-28}}
  {output 990 table_issue_free {26}}
  {output 995 table_issue_free {7 16}}
  {output 1015 table_issue_free {4 18}}
  {output 1020 table_issue_free {8 14-15}}
  {output 1030 table_issue_free {3}}
  {output 1040 table_issue_free {5}}
  {output 1020 table_issue_ready {4 7 27}}
  {output 1025 table_issue_ready {9 14 17 23 26}}
  {output 1030 table_issue_ready {5 11 21}}
  {output 1035 table_issue_ready {2 8 20 22 24}}
  {output 1050 table_issue_ready {15 18 30}}
  {output 1055 table_issue_ready {6 10 19 25 29}}
  {output 1060 table_issue_ready {1 12 28 31}}
  {output 1065 table_issue_ready {3 13 16}}
  {output 1070 table_issue_ready {0}}
  {output 1115 table_issue_valid {31}}
  {output 1130 table_issue_valid {7 9 11 19 25}}
  {output 1135 table_issue_valid {1 3 5 10 12-13 16-17}}
  {output 1140 table_issue_valid {0 6 8 14-15 23}}
  {output 1145 table_issue_valid {2 4 21 27 29-30}}
  {output 1150 table_issue_valid {18 22 26}}
  {output 1155 table_issue_valid {28}}
  {output 1160 table_issue_valid {20 24}}
  {output 875 table_lock_any_ready {}}
  {output 885 table_lock_in_flight {30}}
  {output 895 table_lock_in_flight {4 20}}
  {output 905 table_lock_in_flight {8}}
  {output 915 table_lock_in_flight {5}}
  {output 920 table_lock_in_flight {15 18 21-22 28}}
  {output 925 table_lock_in_flight {7 11}}
  {output 930 table_lock_in_flight {13}}
  {output 935 table_lock_in_flight {29}}
  {output 940 table_lock_in_flight {0 23}}
  {output 950 table_lock_in_flight {25}}
  {output 955 table_lock_in_flight {2 10 14 26}}
  {output 960 table_lock_in_flight {1 17}}
  {output 965 table_lock_in_flight {3 6 27}}
  {output 975 table_lock_in_flight {12 24}}
  {output 980 table_lock_in_flight {9}}
  {output 995 table_lock_in_flight {31}}
  {output 1000 table_lock_in_flight {19}}
  {output 1010 table_lock_in_flight {16}}
  {output 1060 table_lock_set {35}}
  {output 1065 table_lock_set {208 217}}
  {output 1070 table_lock_set {103 248}}
  {output 1075 table_lock_set {32 39 80 96 99 102 129 134-135 198 206}}
  {output 1080 table_lock_set {33-34 36 38 58-59 97-98 100-101 130-131 133 148 160-167 202 216 218-223 225 231 233}}
  {output 1085 table_lock_set {37 41 44 132 192 194-197 199 249-255}}
  {output 1090 table_lock_set {42 106-108 110 120 124 126 128 168 171 193 226-227 229-230}}
  {output 1095 table_lock_set {27-28 30 40 43 45-47 104-105 109 111 121 123 125 146 170 172 224 228}}
  {output 1100 table_lock_set {25-26 29 31 83 122 127 139-140 169 173-175 243 245}}
  {output 1105 table_lock_set {24 57 66 85 138 204 209 211 236 239}}
  {output 1110 table_lock_set {11 51 86 136-137 141-143 145 191 232 234 237}}
  {output 1115 table_lock_set {56 60 62-63 79 87 118 189 205 210 213-215 238}}
  {output 1120 table_lock_set {48-49 52 54 61 74 82 115 184-185 200 203}}
  {output 1125 table_lock_set {16-17 53 55 67 72 76 84 114 153 178 183 187 201 207 212 244}}
  {output 1130 table_lock_set {1 3-4 19 21 23 50 73 77-78 81 113 117 155 177 182 186 188 190 235 240 247}}
  {output 1135 table_lock_set {5 7 10 20 64-65 68-69 71 75 88-95 119 179 241}}
  {output 1140 table_lock_set {70 112 116 144 147 149 151-152 158 176 181 242}}
  {output 1145 table_lock_set {6 15 150 154 156-157 159 180 246}}
  {output 1150 table_lock_set {9}}
  {output 1155 table_lock_set {8 12-14}}
  {output 1165 table_lock_set {0 2 18 22}}
  {input 525 wake {3-4 19-20 35-36 51-52}}
  {input 530 wake {12 28 44 60}}
  {input 535 wake {6-8 13 15-16 22-24 29 31-32 38-40 45 47-48 54-56 61 63-64}}
  {input 540 wake {5 21 37 53}}
  {input 545 wake {10 14 17-18 25-26 30 33-34 41-42 46 50 58 62 65-66}}
  {input 550 wake {9 11 27 43 49 57 59}}
  {input 640 wake {115}}
  {input 650 wake {75}}
  {input 655 wake {84 99}}
  {input 660 wake {79 100 104 108 116}}
  {input 665 wake {76 80-81 87-88 92 107 119}}
  {input 670 wake {67 83 85-86 95-96 103 112 117-118 120-121 129}}
  {input 675 wake {77-78 93 102 111 114}}
  {input 680 wake {74 89-90 94 97 106}}
  {input 685 wake {101 105 109-110 113 122 127-128}}
  {input 690 wake {91}}
  {input 695 wake {68 71-72}}
  {input 700 wake {70}}
  {input 705 wake {69 73}}
  {input 710 wake {125}}
  {input 715 wake {98}}
  {input 720 wake {82 126 130}}
  {input 725 wake {123}}
  {input 745 wake {124}}
  {input 750 wake {1}}
  {input 755 wake {0}}
  {input 950 wake {2}}
}
dict set part_port_budgets sfl_wdb {
  {input 840 data_ingress_wdb_free_p5 {5}}
  {input 845 data_ingress_wdb_free_p5 {0-4}}
  {input 415 data_ingress_wdb_read_p4 {5}}
  {input 975 data_ingress_wdb_read_p4 {0-4}}
  {output 1060 ingress_mshr_wdb_grant {}}
  {output 1620 ingress_pipe_stall_req {}}
  {output 1215 ingress_wdb_rdata {73-74 80-82 84 86 89 94 100 102-104 106 112-113 115 118 120-121 128-130 135-137 141 144 148 150 163 174 179-180 186-187 190-191 199 202 226 229 236 241 245-247 259 265 279 281 290 293-295 306 310-312 327 348 352 368 377 396-398 400 402 407 411-412 414 428 432 435 439 445 454 459-460 463-465 478 497 516 519-520 527 540 543-544 548 559 565 578-579}}
  {output 1220 ingress_wdb_rdata {3}}
  {output 1225 ingress_wdb_rdata {0-1 5-7 72 75-79 83 85 87-88 90-93 95-99 101 105 107-111 114 116-117 119 122-127 131-134 138-140 142-143 145-147 149 151-162 164-173 175-178 181-185 188-189 192-198 200-201 203-225 227-228 230-235 237-240 242-244 248-258 260-264 266-278 280 282-289 291-292 296-305 307-309 313-326 328-347 349-351 353-367 369-376 378-395 399 401 403-406 408-410 413 415-427 429-431 433-434 436-438 440-444 446-453 455-458 461-462 466-477 479-496 498-515 517-518 521-526 528-539 541-542 545-547 549-558 560-564 566-577 580-583}}
  {output 1230 ingress_wdb_rdata {4}}
  {output 1235 ingress_wdb_rdata {2}}
  {output 1250 ingress_wdb_rdata {14 19-22 36-38 51-54 57-58 62-63 68-70}}
  {output 1255 ingress_wdb_rdata {12-13 15 17-18 23 27 31 39 44-47 49-50 55-56 60-61 71}}
  {output 1260 ingress_wdb_rdata {25-26 28-30}}
  {output 1265 ingress_wdb_rdata {33-35}}
  {output 1270 ingress_wdb_rdata {10 65-67}}
  {output 1275 ingress_wdb_rdata {8-9 11 16 24 32 40-43 48 59 64}}
  {input 1285 ingress_wdb_store {}}
  {input 1255 ingress_wdb_store_data {0-7 72-583}}
  {input 1360 ingress_wdb_store_data {8-10 71}}
  {input 1390 ingress_wdb_store_data {11-70}}
  {input 810 mshr_ingress_wdb_free {5}}
  {input 830 mshr_ingress_wdb_free {0 2-3}}
  {input 835 mshr_ingress_wdb_free {1 4}}
  {input 635 mshr_ingress_wdb_read {5}}
  {input 1105 mshr_ingress_wdb_read {0-4}}
  {output 560 wdb_busy {0-31}}
  {output 525 wdb_credit_free_count {0}}
  {output 705 wdb_credit_free_count {1}}
  {output 1285 wdb_ingress_space {}}
  {output 1105 wdb_ingress_store_index {0}}
  {output 1140 wdb_ingress_store_index {3}}
  {output 1145 wdb_ingress_store_index {4}}
  {output 1150 wdb_ingress_store_index {1-2}}
}
# END GENERATED PART BUDGETS sfl_ingress
# BEGIN GENERATED PART BUDGETS sfl_data_array
# Written by syn/port_budget.py --parent sfl_data_array from the synthesized port timing
# of its parts and its own budgets above, with 100 ps of route between parts.
dict set part_port_budgets sfl_data_access {
  {output 950 access_read_cmd_p4 {31-32}}
  {output 960 access_read_cmd_p4 {0-30 33-74 79-86}}
  {output 1045 access_read_cmd_p4 {75-76}}
  {output 1050 access_read_cmd_p4 {77}}
  {output 1060 access_read_cmd_p4 {78}}
  {output 1090 access_read_cmd_p4 {87}}
  {output 630 access_way_addr_fill {6}}
  {output 640 access_way_addr_fill {0-5 7}}
  {output 1000 access_way_addr_held {0-7}}
  {output 1010 access_way_addr_p4 {0-7}}
  {output 715 access_way_addr_p7 {0-7}}
  {output 430 access_way_select {39 79}}
  {output 440 access_way_select {4 9 14 78}}
  {output 445 access_way_select {19 44 49 54 63 68 73}}
  {output 450 access_way_select {59 64}}
  {output 455 access_way_select {29 34 69 74}}
  {output 460 access_way_select {18 23 28 33 38 43 48 53 58}}
  {output 465 access_way_select {3 8 13 24}}
  {output 645 access_way_select {1 6 11 16 21 36 56 76}}
  {output 650 access_way_select {26 31 41 46 51 61 66 71}}
  {output 740 access_way_select {15}}
  {output 745 access_way_select {0 5 10 35 55}}
  {output 750 access_way_select {20 25 30 40 45 50}}
  {output 755 access_way_select {70}}
  {output 760 access_way_select {60 65 75}}
  {output 995 access_way_select {37 77}}
  {output 1000 access_way_select {22 62}}
  {output 1005 access_way_select {2 7 12 42 47 52}}
  {output 1010 access_way_select {17 57}}
  {output 1015 access_way_select {32 72}}
  {output 1020 access_way_select {27 67}}
  {output 430 access_way_word_fill {431}}
  {output 445 access_way_word_fill {71 359 575}}
  {output 455 access_way_word_fill {215}}
  {output 465 access_way_word_fill {287}}
  {output 475 access_way_word_fill {503}}
  {output 485 access_way_word_fill {143}}
  {output 495 access_way_word_fill {427}}
  {output 510 access_way_word_fill {573}}
  {output 515 access_way_word_fill {281 283 353 570 572}}
  {output 520 access_way_word_fill {64-65 211 428-429 501}}
  {output 525 access_way_word_fill {68 208-209 213 280 356 424 426 499 571}}
  {output 530 access_way_word_fill {67 212 425 569}}
  {output 535 access_way_word_fill {137 354 357}}
  {output 540 access_way_word_fill {355 497}}
  {output 545 access_way_word_fill {282 285 352 496 500}}
  {output 550 access_way_word_fill {66 69 136 138 498 568}}
  {output 555 access_way_word_fill {139 210}}
  {output 560 access_way_word_fill {140-141}}
  {output 565 access_way_word_fill {284}}
  {output 575 access_way_word_fill {70 502}}
  {output 585 access_way_word_fill {574}}
  {output 595 access_way_word_fill {214 286 358 430}}
  {output 620 access_way_word_fill {142}}
  {output 655 access_way_word_fill {394}}
  {output 670 access_way_word_fill {177 251 265 293 367 378 432 522 541 545}}
  {output 675 access_way_word_fill {1 7 402 450 511 533}}
  {output 680 access_way_word_fill {41 47 73 77 79 125 149 171 220 253 256 269-270 292 346-347 364 371 386 388 404 406 409-410 418 436 440 453 465 475 483 508 546 548}}
  {output 685 access_way_word_fill {24 33 53 60 72 105 132 151 155 181 185 193 197 204 248 306 361-362 374 382 469 473 504 553}}
  {output 690 access_way_word_fill {4 6 8 11 14 18 26 46 57 59 76 94 101 109 115 134 152 162-163 178 203 207 219 221 223 227 267 271 290 304 308 312 316 335 373 376 379 381 393 396 403 405 411 417 433 438-439 444 451 472 476 489-492 505-506 513 515 518 523 530 532 535 554 559-560 562}}
  {output 695 access_way_word_fill {3 5 9 15 19 37 45 55 61 63 78 80-81 84 89 107 113 118 121 123-124 130 144-146 172 179-180 182 186 191 196 205 217 226 228 236 249 266 276 294 299 305 307 321 329-330 337 339 348 363 368-370 375 380 383-384 389-391 401 413 415 420 435 437 441 443 454 459 461 467 480-482 484 509 516 528 536-537 549 555 564}}
  {output 700 access_way_word_fill {12 34 40 42 48 129 133 153 183 195 198-199 202 206 231 259 274 297 310-311 319 323 446 470 514 520 529 534 542 557 561}}
  {output 705 access_way_word_fill {0 2 10 13 16-17 20-23 25 27-31 35-36 38-39 43-44 49-52 54 58 62 74-75 82-83 85-88 90-93 95-98 100 102-104 106 108 110-112 114 116-117 119-120 122 126-128 131 135 148 154 156-159 161 164-167 169-170 174-176 184 187-190 192 194 200-201 216 222 224-225 229-230 233-235 237 239 241-247 250 252 254-255 257-258 260-264 268 272-273 275 277-279 288-289 291 295-296 298 300-302 309 313-315 317-318 320 322 324-328 331-334 336 338 340 342-345 349-351 360 365-366 372 377 385 387 392 395 397-400 407 412 414 416 419 421-423 434 442 445 447-449 452 455 457-458 460 462 464 466 468 471 474 477-479 486 493-495 507 510 512 517 519 521 524-527 531 538-540 543-544 547 550-552 556 558 563 565-567}}
  {output 710 access_way_word_fill {32 56 99 147 150 160 168 173 218 232 238 240 303 341 408 456 463 485 487-488}}
  {output 1010 access_way_word_held {0-575}}
  {output 1010 data_ingress_wdb_read_p4 {0-4}}
  {output 1565 data_ingress_wdb_read_p4 {5}}
  {output 1110 data_mshr_fill_ready {}}
  {output 1580 data_pipe_stall_req {}}
  {input 370 mshr_data_fill {522}}
  {input 375 mshr_data_fill {520-521 523}}
  {input 430 mshr_data_fill {532}}
  {input 665 mshr_data_fill {40 64 139 152 160 447-448}}
  {input 670 mshr_data_fill {31 82 88 93 95-97 99 103-104 108 111 114 126 142 153 158 161 165 176 182 202 216-217 222-225 231 256 261 279 285 289 314 316-320 368 376 409 415-418 420 422-423 426 428 431 445-446}}
  {input 675 mshr_data_fill {8 18 21 25 28-29 33 35-36 38-39 43-44 46-47 51-52 56-60 62 66 70 75 83 85-87 90-91 98 100 102 106 110 112 116-117 119-120 122 127-128 131 135 146 148-151 156-157 159 166-168 179-181 184 192-193 200 206 209 213-214 218-219 221 226 228-229 234 236 238-239 242 244-248 252 257 259 262-263 265 267 271 274 276-278 290 293-294 296 298 300-304 307-310 312 321 325-328 333-334 340 345 353 355 360 363 365-367 375 380 382 384 387 389-391 394 402 405 407-408 412 424 434 437-439 453-455 459 462 464 466 469 471 473 476-479 483 490-492 495-496 499 502-504 508 510 515 517-519}}
  {input 680 mshr_data_fill {10 20 24 30 37 42 48 50 74 92 129 133 140 145 162 175 186-187 190-191 194 198 208 215 227 230 241 243 258 264 272-273 286-287 291 295 299 406 430 472 481 486 494 509 513}}
  {input 690 mshr_data_fill {11 138 507}}
  {input 695 mshr_data_fill {23 27 45 53 63 69 71 78 80 89 124 136-137 164 171-172 174 183 188 210 250 281 306 315 331 336-338 343 351-352 358-359 383 395 401 414 419 421 440-442 444 461}}
  {input 700 mshr_data_fill {12-14 16-17 19 22 34 54 67 76 81 84 94 107 109 113 115 118 121 123 130 134 144 154-155 178 195 197 199 201 203 205 207 211-212 220 233 251 255 260 270 275 280 283-284 292 297 305 311 313 324 341 344 347-349 357 369 371 379 381 385 388 393 397-399 403-404 411 427 432 436 451-452 457 465 468 470 480 482 488-489 501 506 511-512 516}}
  {input 705 mshr_data_fill {26 65 101 170 266 288 361 364 373 449-450 458 467 475 484 487 514}}
  {input 715 mshr_data_fill {32 72 173 189 329-330 350 429 505}}
  {input 720 mshr_data_fill {41 61 68 77 105 125 132 141 143 147 177 185 196 232 237 240 268 282 339 342 400 413 425 433 443 456 498 500}}
  {input 725 mshr_data_fill {49 55 73 79 163 204 253-254 322-323 332 354 356 372 374 377-378 386 396}}
  {input 730 mshr_data_fill {1-2 5-6 370 410 435 460 463}}
  {input 735 mshr_data_fill {3-4}}
  {input 740 mshr_data_fill {9 15 485 493}}
  {input 745 mshr_data_fill {169 235 249 335 346 392 497}}
  {input 750 mshr_data_fill {269 474}}
  {input 755 mshr_data_fill {7}}
  {input 770 mshr_data_fill {362}}
  {input 775 mshr_data_fill {0}}
  {input 875 mshr_data_fill {524-529 531}}
  {input 895 mshr_data_fill {530}}
  {input 1030 pipe_data_cmd_p3 {26-30}}
  {input 1035 pipe_data_cmd_p3 {1-12}}
  {input 1065 pipe_data_cmd_p3 {86}}
  {input 1085 pipe_data_cmd_p3 {0 84}}
  {input 1090 pipe_data_cmd_p3 {79}}
  {input 1095 pipe_data_cmd_p3 {80-83 85}}
  {input 1130 pipe_data_cmd_p3 {24}}
  {input 1180 pipe_data_cmd_p3 {13}}
  {input 1210 pipe_data_cmd_p3 {15}}
  {input 1345 pipe_data_cmd_p3 {17}}
  {input 1350 pipe_data_cmd_p3 {18-20}}
  {input 1365 pipe_data_cmd_p3 {16}}
  {input 1515 pipe_data_cmd_p3 {32}}
  {input 1530 pipe_data_cmd_p3 {21}}
  {input 1540 pipe_data_cmd_p3 {77}}
  {input 1545 pipe_data_cmd_p3 {14 22-23 87}}
  {input 1550 pipe_data_cmd_p3 {78}}
  {input 1555 pipe_data_cmd_p3 {25 31}}
  {input 1570 pipe_data_cmd_p3 {75-76}}
  {input 1610 pipe_data_cmd_p3 {47-48}}
  {input 1615 pipe_data_cmd_p3 {41-45}}
  {input 1620 pipe_data_cmd_p3 {46}}
  {input 1625 pipe_data_cmd_p3 {39-40}}
  {input 1630 pipe_data_cmd_p3 {33-37}}
  {input 1635 pipe_data_cmd_p3 {38 49-74}}
  {input 995 pipe_stall {}}
  {input 330 write_access_stage_p7 {0 2}}
  {input 335 write_access_stage_p7 {3}}
  {input 340 write_access_stage_p7 {1}}
  {input 395 write_access_stage_p7 {12}}
  {input 670 write_access_stage_p7 {4-11}}
  {input 955 write_access_word_p7 {0-575}}
}
dict set part_port_budgets sfl_data_read {
  {input 895 access_read_cmd_p4 {87}}
  {input 920 access_read_cmd_p4 {78}}
  {input 935 access_read_cmd_p4 {75-77}}
  {input 1020 access_read_cmd_p4 {0-30 33-74 79-86}}
  {input 1030 access_read_cmd_p4 {31-32}}
  {output 935 data_err_event {86}}
  {output 955 data_err_event {0 11-12 85 87}}
  {output 960 data_err_event {28-39 43-84}}
  {output 965 data_err_event {1-4 8-10 13-15}}
  {output 1020 data_err_event {5-7 16-27 40-42 88}}
  {output 1050 data_err_event {89}}
  {output 1135 data_ingress_wdb_free_p5 {0-4}}
  {output 1140 data_ingress_wdb_free_p5 {5}}
  {output 290 data_rsp_push_p5 {10 24 39 70}}
  {output 305 data_rsp_push_p5 {11}}
  {output 310 data_rsp_push_p5 {25 56}}
  {output 315 data_rsp_push_p5 {40 54-55 68 71}}
  {output 320 data_rsp_push_p5 {22 37 53}}
  {output 325 data_rsp_push_p5 {62-63}}
  {output 330 data_rsp_push_p5 {15-16 18 23 27 30-33 38 42 45-48 58 64 69}}
  {output 335 data_rsp_push_p5 {9 12 17 61}}
  {output 340 data_rsp_push_p5 {19 34 65}}
  {output 345 data_rsp_push_p5 {84 86}}
  {output 350 data_rsp_push_p5 {8 13 21 29 35-36 43-44 59-60 66-67}}
  {output 355 data_rsp_push_p5 {14 20 28 98 184 199 312}}
  {output 360 data_rsp_push_p5 {73 99 102-103 136 139 143 145 149 153-155 160 164 168-169 171-173 175 190-191 272-273 284-285 287 297-298 300 302-303 313 318-319}}
  {output 365 data_rsp_push_p5 {1 144 147-148 150 174 189 268-269 281 286 288 299 301 314 317}}
  {output 370 data_rsp_push_p5 {41 76 85 92 97 100 107 140 156-157 170 180 183 188 192 276 279-280 289 292-295}}
  {output 375 data_rsp_push_p5 {26 50-52 77 82 91 105-106 112 121-123 128 137-138 151-152 166-167 177-179 181-182 267 271 296 304 306-307 310-311 320 327}}
  {output 380 data_rsp_push_p5 {72 163 165 176 305 308-309}}
  {output 385 data_rsp_push_p5 {57 80-81 95-96 110-111 113 116 126-127 162}}
  {output 390 data_rsp_push_p5 {49 74 83 87-88 101 114-115 117-119 158-159 270 282-283 315-316 333-334 347-348 359 363 390}}
  {output 395 data_rsp_push_p5 {141-142 146 161 185-187 195-197 241 332 336 338 342-344 346 351-353 357 361 364 366 368 379 382 469 500}}
  {output 400 data_rsp_push_p5 {4 193-194 198 243 256 264-266 274-275 278 330 358 388 391 456 461-462 475-477 484 490-492 506 508}}
  {output 405 data_rsp_push_p5 {75 78-79 89-90 93-94 104 108-109 120 124-125 135 209 224 239 242 246-247 277 290-291 322-324 326 367 384 466-468 481-483 496 498 512}}
  {output 410 data_rsp_push_p5 {0 202 216 218 233 255 321 325 397 410-411 413 425-426 441 443-444 499}}
  {output 415 data_rsp_push_p5 {130-131 133 207-208 221 223 230-231 238 252 393-394 396 406 408-409 421 423 438 452 454 457 478 493 497}}
  {output 420 data_rsp_push_p5 {129 132 134 201 206 210-211 215 222 226-227 236 249 254 329 331 340-341 345 349 355-356 360 362 369-370 373 376-378 380 386-387 389 401-402 415-416 429-432 437 446-447 459 463 488 509}}
  {output 425 data_rsp_push_p5 {203 212 214 225 232 237 240 253 339 354 385 400 405 420 428 439 470-471 473 486 501-503}}
  {output 430 data_rsp_push_p5 {200 213 228-229 244-245 337 365 383 392 398 404 450-451 458 460 472 474 485 487 489 504-505 507}}
  {output 435 data_rsp_push_p5 {2 328 335 371-372 374-375 418-419 442 449 464-465 494 510-511}}
  {output 440 data_rsp_push_p5 {3 217 219 248 263 350 381 412 424 427 440 479-480 495}}
  {output 445 data_rsp_push_p5 {7 204-205 234 250 395 403 407 422 434-436 453 455}}
  {output 450 data_rsp_push_p5 {220 235 251 260}}
  {output 455 data_rsp_push_p5 {257 261 399 414 417 445 448 516-517 519}}
  {output 460 data_rsp_push_p5 {259 433 513 518}}
  {output 465 data_rsp_push_p5 {5 514-515}}
  {output 475 data_rsp_push_p5 {6}}
  {output 480 data_rsp_push_p5 {262}}
  {output 485 data_rsp_push_p5 {258}}
  {output 870 data_rsp_push_p5 {533}}
  {output 950 data_rsp_push_p5 {520-532}}
  {output 1040 data_rsp_push_valid_p5 {}}
  {output 240 data_wbb_data_p5 {74 103}}
  {output 245 data_wbb_data_p5 {88 134}}
  {output 250 data_wbb_data_p5 {89}}
  {output 255 data_wbb_data_p5 {75 86 104 118 120 135}}
  {output 265 data_wbb_data_p5 {73 80 82 94 101-102 106 112 117 119 128 132}}
  {output 270 data_wbb_data_p5 {79 81 87 91 95-97 109 111 122 126-127 129 133}}
  {output 275 data_wbb_data_p5 {76 110 125}}
  {output 280 data_wbb_data_p5 {83-84 98 100 130 148 150}}
  {output 285 data_wbb_data_p5 {72 77 85 93 99 107-108 123-124 131 137 163 236 348 377}}
  {output 290 data_wbb_data_p5 {1 78 92 162 166-167 203 207 209 213 217 224 228 232 237 239 248 254-255 263 349 361-362 364 376}}
  {output 295 data_wbb_data_p5 {105 115 136 141 186-187 200 208 211-212 218-219 233 235 238 241 245-247 253 332-333 336-337 345 350-352 363 365-368 378 381-383}}
  {output 300 data_wbb_data_p5 {90 121 140 144 146 149 155-156 161 164 169-171 176 180 185 191-192 202 204 214-216 220-221 226 229 231 234 242-244 252 256 331 340 343-344 353 356-360 370-371 374-375 384 391}}
  {output 305 data_wbb_data_p5 {113-114 116 174 190 201 227 230 240 259 335 369 372-373 397-398 411 428 454}}
  {output 310 data_wbb_data_p5 {4 145 159-160 175 177-179 181-183 334 346-347 379-380 396 400 412 548}}
  {output 315 data_wbb_data_p5 {138 147 151-152 165 205-206 210 222-223 225 249-251 260-261 305-306 310-311 402 406-408 410 415-417 421 423 425 427 430 432 443 446 520 533 540 564}}
  {output 320 data_wbb_data_p5 {139 142-143 153-154 157-158 168 172-173 184 188-189 199 257-258 262 294-295 307 320 328-330 338-339 341-342 354-355 394 422 431 448 452 455 460 525-526 531-532 539 541 546-547 554-556 562 570 572}}
  {output 325 data_wbb_data_p5 {0 265-266 273 279-280 282 288 290 297 303 319 385-390 461 464-465 473-475 477 489-490 505 507-508 516 530 545 560 563 576}}
  {output 330 data_wbb_data_p5 {193-198 270-272 275 285 287 291 293 300 302 316 457-458 470 472 485 487 501-502 518 521 523 527 542 552 557 561 565 573}}
  {output 335 data_wbb_data_p5 {267 274 276 278 286 289 296 304 313 317-318 393 395 403-405 409 413 418-420 424 426 433-435 437 439-442 444 449-451 453 466 469 479-480 484 493-496 510-511 534-535 537 550 566-567}}
  {output 340 data_wbb_data_p5 {3 264 277 281 292 301 308-309 312 327 392 401 414 429 436 445 447 456 459 462 468 482-483 492 503 506 513-515 519 522 524 536 538 549 551 553 558 568-569 571}}
  {output 345 data_wbb_data_p5 {2 283 399 438 476 504 528-529 543-544 559 574-575}}
  {output 350 data_wbb_data_p5 {7 268-269 298 314 463 467 471 478 486 488 491 497-500 517}}
  {output 355 data_wbb_data_p5 {5 284 299 315 321 324-325 481 512 580-581 583}}
  {output 360 data_wbb_data_p5 {6 323 509 577-579 582}}
  {output 370 data_wbb_data_p5 {326}}
  {output 375 data_wbb_data_p5 {322}}
  {output 615 data_wbb_data_p5 {8-71}}
  {output 950 data_wbb_data_p5 {584-588}}
  {output 1045 data_wbb_data_p5 {589}}
  {input 705 ingress_wdb_rdata {8-9 16 24 32 40-43 48 59 64}}
  {input 710 ingress_wdb_rdata {10-11 65-67}}
  {input 715 ingress_wdb_rdata {33-34}}
  {input 720 ingress_wdb_rdata {25 28-29 35}}
  {input 725 ingress_wdb_rdata {13 15 17 23 26-27 30-31 39 44-47 49 55-56 60 71}}
  {input 730 ingress_wdb_rdata {12 14 18-22 36-38 50-54 57-58 61-63 68-70}}
  {input 745 ingress_wdb_rdata {2}}
  {input 750 ingress_wdb_rdata {4}}
  {input 755 ingress_wdb_rdata {0-1 5-7 72 75-79 83 85 87-88 90-93 95-99 101 105 107-111 114 116-117 119 122-127 131-134 138-140 142-143 145-147 149 151-162 164-173 175-178 181-185 188-189 192-198 200-201 203-225 227-228 230-235 237-240 242-244 248-258 260-264 266-278 280 282-289 291-292 296-305 307-309 313-326 328-347 349-351 353-367 369-376 378-395 399 401 403-406 408-410 413 415-427 429-431 433-434 436-438 440-444 446-453 455-458 461-462 466-477 479-496 498-515 517-518 521-526 528-539 541-542 545-547 549-558 560-564 566-577 580-583}}
  {input 760 ingress_wdb_rdata {3}}
  {input 765 ingress_wdb_rdata {73-74 80-82 84 86 89 94 100 102-104 106 112-113 115 118 120-121 128-130 135-137 141 144 148 150 163 174 179-180 186-187 190-191 199 202 226 229 236 241 245-247 259 265 279 281 290 293-295 306 310-312 327 348 352 368 377 396-398 400 402 407 411-412 414 428 432 435 439 445 454 459-460 463-465 478 497 516 519-520 527 540 543-544 548 559 565 578-579}}
  {input 995 pipe_stall {}}
  {output 1840 read_way_sub_bank_select_p5 {4}}
  {output 1845 read_way_sub_bank_select_p5 {0-3 5-15}}
  {output 1060 read_write_line_p6 {134}}
  {output 1070 read_write_line_p6 {1}}
  {output 1085 read_write_line_p6 {9 283 313 335}}
  {output 1095 read_write_line_p6 {501}}
  {output 1100 read_write_line_p6 {4 7}}
  {output 1105 read_write_line_p6 {137 509}}
  {output 1110 read_write_line_p6 {0 15 57 179 289 364-365 373 399 441}}
  {output 1115 read_write_line_p6 {3 5-6 18 445}}
  {output 1120 read_write_line_p6 {181}}
  {output 1125 read_write_line_p6 {2}}
  {output 1130 read_write_line_p6 {19 68 74-75 99 132 227 268 297 314 361 386}}
  {output 1135 read_write_line_p6 {12-13 27 29 37 45 53 58 61 70 72 78 108 116 124-125 163 205 264 269 272 275-277 290 299 316 322 328 336 359 363 367 372 374 382 388 390 421 425 429 452 463 505 510-511}}
  {output 1140 read_write_line_p6 {120-121 155 323 368}}
  {output 1150 read_write_line_p6 {154}}
  {output 1155 read_write_line_p6 {8 14 38 41 60 65-66 73 79 84 86 88-89 100-101 109 113 117 119 129 139 148 152 166-167 180 220 235 243 258 260 265 282 284 293 298 306-307 315 321 332 339 341-342 354-357 362 369-371 375 385 387 389 406 442 454 457 497-498}}
  {output 1160 read_write_line_p6 {10-11 16-17 20-26 28 30-32 34-36 39-40 42-44 46-52 55-56 59 63-64 67 69 71 76-77 80-83 85 87 90-91 93-96 98 102-107 110-111 114-115 118 122-123 126-128 130-131 133 135 214-216 222 224 244-246 254-255 262 266-267 270-271 273-274 278 280-281 285-286 288 291-292 294-295 300-303 305 308-310 317-319 324-327 329-331 333-334 337 340 343-352 358 360 366 376-381 383-384 391 417 420 423-424 427 431 437 440 448 451 455 458 465-466 499 502-503}}
  {output 1165 read_write_line_p6 {33 54 62 92 97 112 249 252-253 279 287 296 304 311-312 320 338 353}}
  {output 1175 read_write_line_p6 {147 164 193 394}}
  {output 1180 read_write_line_p6 {136 150 162 165 169 177 182-184 186 194 196-198 200-202 204 206-208 211-213 218-219 221 223 226 228-231 238 250 257 259 261 263 393 397 400-401 403 407-408 414 418-419 422 430 433-434 438 443 446 449-450 453 456 459-461 486 489 493 504 507 512-514}}
  {output 1185 read_write_line_p6 {138 140 143-144 146 149 151 153 156-161 168 170 172-176 178 192 195 199 203 209-210 217 225 232-234 236-237 239-242 247-248 251 392 395-396 398 402 404-405 409-413 415-416 426 428 432 435-436 439 444 447 462 464 467-480 482-485 487-488 490-492 494-496 500 506 508 515-519}}
  {output 1190 read_write_line_p6 {141-142 145 171 185 187-191 256 481}}
  {output 960 read_write_stage_p6 {0-11}}
  {output 1045 read_write_stage_p6 {12}}
  {input 510 way_read_word_p5 {1548 4428 5004 7884}}
  {input 515 way_read_word_p5 {396 406 419 982 1528 1565 1571 2124 2134 2299 2717 2875 3276 3286 3869 4027 4408 4451 4603 4984 5014 5021 5590 5755 6156 6166 6331 6732 6742 6755 7318 7325 7331 7483 8440 8460 8477 8483 9046 9211}}
  {input 520 way_read_word_p5 {376 403 948 952 989 1723 2131 2141 2147 2723 3252 3256 3283 3859 4404 5011 5560 5603 6173 6179 6712 6739 6749 7864 7891 8436 8467 8635}}
  {input 525 way_read_word_p5 {372 495 953 979 1524 2302 2676 2878 3257 3375 3951 4409 4488 5103 5182 5758 6163 6216 6334 6708 7284 7407 7860 8441 8638 9135}}
  {input 530 way_read_word_p5 {377 393 398 401 409 574 969 977 1032 1133 1529 1545 1550 1608 1709 1726 2137 2223 2285 2681 2702 2705 2760 2799 3281 3336 3437 3849 3857 4410 4430 4433 4441 4589 5017 5165 5562 5577 5582 5640 6153 6158 6161 6255 6317 6713 6792 6831 6893 6910 7289 7310 7313 7469 7865 7881 7897 7944 8062 8457 8462 8465 8473 9096 9197}}
  {input 535 way_read_word_p5 {573 954 985 1004-1005 1149 1581 1725 2106 2126 2682 2697 2704 2713 3258 3453 3856 3885 4432 5008 5584 5613 5757 6138 6169 6333 6714 6734 6737 6745 6909 7290 7305 7341 7916 8061 8442 9040 9069}}
  {input 540 way_read_word_p5 {389 399-400 410 428-429 962 965 976 1538 1540-1541 1551-1552 1566 1580 2114 2117 2128 2301 2690 2692 2732 3266 3280 3290 3309 3837 3842 3844-3845 3852 3855 3866 4418 4420-4422 4438 4442 4446 4989 4994 4996-4997 5007 5018 5036 5570 5572-5573 5580 5594 5598 5612 6146 6149-6150 6160 6170 6189 6722 6724 6736 6764-6765 6907 7298 7301 7312 7485 7874 7877 7887-7888 7898 8450 8452-8453 8463-8464 8478 8492 9068}}
  {input 545 way_read_word_p5 {381 384 386 388 390 402 414 425 431 525-526 957 964 966 972 975 986 990 1007 1102 1533 1536 1562 1583 2109 2112-2113 2116 2130 2138-2139 2142 2153 2254 2688 2693-2694 2700 2714 2718 2729 2829-2830 3261 3265 3268-3270 3279 3282 3294 3451 3832 3840 3847 3862 3867 3870 3875 3981-3982 4413 4416 4434 4439 4445 4557-4558 4992-4993 5010 5015 5019 5022 5027 5133-5134 5565 5568-5569 5574-5575 5587 5597 5609 5615 5709-5710 6136 6141 6144 6148 6159 6162 6174 6285 6717 6725 6735 6746 6750 6761 6767 6862 7293 7296-7297 7300 7302 7308 7322 7326 7438 7869 7872 7876 7878 7890 7902 7913 8014 8445 8448 8454 8466 8474 8589-8590 9025-9026 9028-9029 9036 9050-9051 9054 9071}}
  {input 550 way_read_word_p5 {312 383 385 391 404 407 411-413 465 506 528 562 571 888 960 967 973 980 983 987 991 995 1085-1086 1100-1101 1145 1147 1151 1535 1537 1543 1554 1556 1558-1560 1564 1567 1659 1661 1676-1678 1680 1714 1724 2104 2119 2125 2132 2135 2234-2235 2237-2238 2253 2680 2685 2691 2701 2708 2710-2711 2715 2735 2813-2814 2828 2832 2866 3192 3255 3264 3271 3277 3284 3292-3293 3299 3305 3390 3404-3406 3442 3449 3452 3831 3839 3853 3863 3868 3871-3872 3881 3963 3965-3966 3980 3984 4018 4025 4028 4344 4407 4415 4419 4423 4429 4435-4436 4440 4444 4447 4497 4541-4542 4545 4554 4556 4560 4594 4920 4980 4983 4991 4999 5005 5012 5016 5020 5023 5039 5114-5115 5117-5118 5121 5132 5136 5170 5179-5180 5183 5496 5556 5559 5567 5571 5588 5591 5596 5599 5649 5690-5691 5693-5694 5708 5712 5746 5753 5759 6143 6145 6151 6157 6164 6167 6171-6172 6176 6185 6191 6266-6267 6270 6282 6284 6286 6335 6720-6721 6727 6733 6740 6743 6747 6751 6842 6845 6860-6861 6864 6898 6905 7288 7303 7309 7314 7316 7319 7343 7421-7422 7437 7481 7800 7871 7879 7885 7892 7894-7895 7899-7901 7907 7997-7998 8012-8013 8016 8050 8059-8060 8376 8451 8455 8470 8476 8479 8489 8571 8588 8626 8636 9015-9016 9021 9024 9037 9044 9047-9048 9053 9059 9105 9147 9149-9150 9165-9166 9168 9202}}
  {input 555 way_read_word_p5 {375 380 382 387 397 408 415-416 500 507 509-510 513 522 524 700-701 703 951 956 959 963 984 988 992 1041 1075 1082-1083 1089 1098 1104 1138 1148 1276-1277 1279 1464 1496 1509 1527 1532 1539 1549 1555 1568 1651-1652 1658 1662 1665 1674 1721 1727 1852-1853 1855 2100 2103 2108 2111 2140 2143-2144 2193 2228 2241 2250 2252 2256 2290 2293 2300 2303 2648 2661 2679 2684 2687 2695 2707 2716 2719 2810-2811 2815 2817 2864 2870 2887 3004-3005 3007 3224 3254 3260 3263 3287-3288 3295-3296 3345 3379 3386-3387 3389 3392 3402 3408 3580-3581 3583 3800 3828 3830 3838 3860 3908 3955 3962 3967 3969 3978 4016 4022 4030-4031 4156-4157 4159 4376 4406 4412 4414 4448 4484 4527 4531 4538-4539 4544 4598 4601 4607 4732-4733 4735 4952 4982 4985 4988 4990 5001 5006 5024 5064 5108 5130 5174 5191 5308-5309 5311 5528 5561 5564 5581 5585 5592 5600 5679 5684 5695 5697 5706 5741 5749-5750 5884-5885 5887 6117 6132 6134-6135 6140 6142 6147 6175 6225 6259-6260 6269 6273 6288 6320 6322 6332 6648 6680 6711 6716 6719 6723 6748 6752 6801 6836 6843 6846 6849 6858 6908 7036-7037 7039 7269 7287 7292 7295 7315 7320 7324 7327-7328 7377 7411 7418-7419 7425 7434 7436 7440 7474 7487 7612-7613 7615 7832 7863 7868 7875 7896 7903-7904 7994-7995 8001 8010 8057 8188-8189 8191 8408 8438-8439 8444 8446-8447 8461 8468 8471 8480 8563 8570 8573-8574 8577 8586 8592 8624 8630 8633 9012 9023 9031 9043 9052 9055 9140 9146 9151 9164 9214-9215}}
  {input 560 way_read_word_p5 {7 124-125 127 272 336 344 354 374 452 456 508 511-512 551 555 557 560 565-566 684 702 848 912 920 949-950 958 1030 1071 1084 1087-1088 1124 1126-1127 1131 1135 1142 1150 1159 1260 1424 1465 1488 1506 1526 1534 1604 1606-1607 1647 1660 1663-1664 1703 1711-1712 1717-1718 1735 1836 2064 2072 2085 2102 2110 2146 2180 2183 2227 2236 2239-2240 2279 2283 2287 2294 2311 2428-2429 2431 2576 2640 2678 2686 2720 2749 2756 2758-2759 2791 2812 2816 2826 2852 2854 2863 2869 2988 3006 3193 3262 3298 3332 3334 3373 3391 3393 3430 3435 3440 3445-3446 3454 3728 3769 3792 3810 3813 3829 3833 3836 3854 3865 3901 3910-3912 3943 3949 3956 3964 4004 4006-4007 4011 4013 4015 4021 4140 4158 4304 4345 4352 4360 4365 4368 4389 4405 4425 4450 4470 4477 4486-4487 4518-4519 4525 4535 4540 4543 4580 4582-4583 4587 4591 4597 4606 4716 4734 4880 4921 4928 4944 4962 4970 4981 4986 5009 5026 5046 5053 5060 5062-5063 5095 5101 5116 5119-5120 5156 5158-5159 5163 5167 5173 5181 5292 5310 5456 5497 5512 5520 5541 5558 5566 5593 5602 5636 5638-5639 5670-5671 5677 5692 5696 5734-5735 5739 5743-5744 5767 5868 6032 6073 6093 6096 6104 6122 6133 6137 6205 6212 6214-6215 6263 6268 6271-6272 6308 6310-6311 6315 6319 6326 6343 6460-6461 6463 6672 6690 6693 6710 6718 6788 6835 6844 6847-6848 6884 6887 6896 6901-6902 6919 7184 7248 7256 7286 7294 7364 7366 7368 7412 7420 7423-7424 7467 7471-7472 7477-7478 7486 7596 7614 7760 7801 7824 7862 7870 7940 7942-7943 7981 7983 7996 7999-8000 8038-8039 8043 8045 8047 8053-8054 8071 8172 8336 8418 8437 8482 8509 8518 8551 8559 8572 8575-8576 8612 8619 8629 8764-8765 8767 8976 8984 8997 9014 9020 9022 9056 9092 9095 9153 9162 9190-9191 9199 9205-9206}}
  {input 565 way_read_word_p5 {108 111 126 313 320 328 331 333 342 356 359 362-363 373 378 418 445 448-450 454-455 457 467 486-487 492-493 503 518 548 550 556 559 686 889 896 904 909 911 917-918 930 938 974 994 996 1012-1015 1021 1024 1026 1028 1031 1033 1043 1056 1062-1063 1069-1070 1121 1125 1129 1141 1263 1278 1472 1480 1485 1487 1493-1494 1508 1511 1515 1525 1553 1561 1570 1572 1588 1590-1591 1593 1597 1600-1602 1609 1623 1638-1639 1645 1655 1670 1697 1700-1702 1705 1707 1728 1854 2000 2041 2048 2059 2061 2063 2069 2084 2090 2101 2105 2121 2129 2164 2166-2167 2169 2173 2176-2177 2182 2184-2185 2195 2214-2215 2220-2221 2231 2276 2278 2281 2295 2412 2415 2430 2617 2624 2632 2635 2646 2666-2667 2677 2722 2724 2740-2743 2753-2754 2790 2797-2798 2807 2853 2855 2857 2859 2861 2871 2984 2990 3001 3152 3200 3208 3213 3215-3216 3221 3242 3253 3273 3278 3289 3316-3318 3325 3329 3335 3366-3367 3374 3383 3388 3425 3428-3429 3431 3439 3447 3564 3567 3582 3776 3784 3787 3789 3791 3797-3798 3812 3815 3818 3834 3874 3892-3895 3897 3904-3906 3913 3923 3927 3942 3948 3950 3968 3974 4001 4005 4009 4012 4023 4037 4142-4143 4329 4363 4367 4373-4374 4386 4391 4394-4395 4452 4460-4461 4468-4469 4471 4473 4475 4480-4482 4489 4491 4499 4503 4524 4526 4550 4568 4577 4581 4585 4588 4599 4605 4712 4718-4719 4729 4936 4939 4941 4943 4949-4950 4964 5037 5044-5045 5047 5049 5051 5056-5058 5065 5067 5075 5079 5088 5094 5100 5102 5126 5144 5153 5155 5157 5161 5164 5175 5184 5189 5294-5295 5481 5504 5515 5517 5525-5526 5538 5546-5547 5557 5604 5620-5622 5625 5629 5632-5634 5641 5651 5655 5664 5676 5678 5687 5702 5729 5731-5733 5737 5751 5871 5886 6080 6088 6091 6095 6101-6102 6114 6123 6178 6196-6199 6201 6208-6210 6227 6246-6247 6252-6253 6278 6305 6309 6316 6325 6327 6336 6444 6462 6608 6649 6656 6664 6669 6671 6692 6698 6709 6729 6754 6756 6772 6774-6775 6781 6785 6790-6791 6793 6822-6823 6829-6830 6886 6889 6891 6895 7020 7038 7225 7232 7240 7245 7247 7253-7254 7268 7274-7275 7285 7321 7330 7332 7348 7350-7351 7357 7360-7362 7367 7369 7398-7399 7405-7406 7415 7460-7463 7465 7598-7599 7808 7816 7819 7821 7823 7829-7830 7847 7850 7861 7866 7886 7889 7906 7924-7927 7933 7936-7938 7945 7955 7974-7975 7991 8033 8036-8037 8041 8064 8190 8377 8384 8392 8395 8397 8400 8406 8423 8427 8501-8503 8505 8513-8514 8516 8519-8521 8531 8550 8556-8558 8582 8614-8615 8617 8621 8623 8631 8748 8751 8766 8912 8953 8960 8975 8981 8996 9002 9013 9017 9033 9038 9041 9049 9058 9060 9076 9085 9088 9094 9111 9120 9126-9127 9133 9148 9152 9185 9188-9189 9195-9196 9207}}
  {input 570 way_read_word_p5 {5 43 110 297 309 319 322 332 334-335 341 371 434 436-439 441 443 459 471 480 482 489 494 530 532 535 544-545 547 549 553 558 567 576 680 687 697 857 859 866 873-874 885 895 898 905 907-908 914 932 935 939 1017 1019 1025 1034-1035 1047 1060 1065 1068 1093-1094 1112 1123 1132 1143 1152 1157 1256-1257 1262 1273 1288 1442 1449-1450 1461 1469 1481 1483-1484 1514 1530 1586 1589 1595 1611 1619 1632 1634 1636-1637 1641 1644 1646 1682 1684 1688 1699 1708 1710 1719 1733 1832 1838-1839 1849 2025 2037 2047 2056-2057 2066 2070 2148 2156-2157 2161 2165 2171 2178 2187 2199 2208 2213 2217 2222 2245-2246 2258 2263-2264 2273 2275 2277 2284 2286 2408-2409 2414 2425 2586 2602 2621 2623 2637 2639 2645 2733 2737-2738 2745 2747 2752 2761 2763 2771 2775 2784 2789 2796 2822 2834 2836 2839-2840 2849 2851 2860 2862 2877 2885 2923 2991 3016 3177 3197 3199 3202 3209 3211-3212 3214 3222 3239 3308 3313-3314 3319 3321 3328 3330 3337 3347 3351 3360 3364 3369 3372 3397-3398 3410 3412 3415-3416 3427 3433 3436 3456 3499 3560-3561 3566 3577 3738-3739 3746 3753-3754 3765 3773 3775 3778 3785 3788 3790 3794 3899 3914-3915 3936 3938 3940-3941 3973 3988 3991-3992 4000 4003 4014 4029 4136-4137 4153 4169 4171 4313 4322 4330 4341 4349 4351 4354 4361 4364 4366 4370 4403 4431 4464 4490 4512 4514 4516-4517 4549 4562 4564 4567 4576 4579 4590 4608 4713 4744 4747 4890-4891 4898 4905-4906 4917 4925 4927 4930 4937 4940 4942 4946 4998 5040 5042 5066 5090 5092-5093 5097 5125 5138 5140 5143 5166 5288-5289 5305 5320 5474 5482 5493 5501 5503 5506 5513 5516 5518-5519 5522 5583 5586 5617-5618 5623 5627 5643 5666 5668-5669 5673 5701 5714 5716 5719-5720 5728 5740 5742 5760 5765 5803 5864-5865 5870 5881 5897 6050 6057-6058 6077 6079 6082 6094 6098 6116 6131 6180 6193 6203 6217-6219 6231 6240 6242 6244-6245 6249 6254 6295-6296 6304 6307 6313 6341 6440 6446-6447 6457 6617 6633 6645 6655 6665 6667-6668 6677-6678 6695 6699 6770 6773 6777 6779 6784 6786 6795 6803 6807 6816 6825 6828 6853-6854 6866 6868 6871-6872 6881 6883 6885 6892 6894 6903 6912 6917 7016 7022-7023 7033 7194 7209 7221 7231 7234 7241 7243-7244 7340 7349 7353 7355 7371 7379 7383 7392 7397 7401 7404 7430 7442 7444 7448 7457 7459 7468 7470 7479 7531 7592 7609 7785-7786 7797 7805 7807 7817 7820 7822 7917 7921-7922 7929 7931 7947 7959 7968 7970 7972 7980 7982 8005-8006 8018 8020 8023-8024 8032 8035 8044 8046 8055 8168-8169 8174-8175 8185 8347 8354 8361 8373 8383 8386 8393 8396 8399 8405 8426 8435 8493 8497-8498 8500 8507 8512 8522-8523 8535 8544 8553 8599-8600 8609 8611 8613 8620 8622 8637 8645 8683 8750 8921 8938 8957 8968 8971 8973 8978 8982 8999 9018 9073-9074 9077-9079 9081 9089-9090 9097 9107 9124-9125 9129 9132 9134 9157-9158 9170 9172 9187 9193 9213}}
  {input 575 way_read_word_p5 {102 104-105 121 137 281-283 290 292-293 298 305 317 329 338 345 424 432-433 458 464 466 470 484-485 514 516-517 536 540-541 619 674 678 681-682 704 712 715 871 893 910 947 1008-1010 1040 1046 1058 1061 1090 1092 1105-1106 1108 1111 1115-1116 1118-1120 1134 1191 1250 1254 1259 1280 1291-1292 1294 1433-1434 1439 1444-1445 1447 1457 1466 1471 1474 1486 1490 1542 1557 1577 1585 1610 1621 1669 1681 1686-1687 1695-1696 1827 1833 1856 1865 1868 1870 2010 2012 2018 2021 2026 2042 2045 2050 2060 2062 2073 2099 2127 2133 2152 2160 2162 2186 2192 2194 2197 2210 2212 2242 2257 2260 2271-2272 2343 2347 2402-2403 2406 2441 2443 2585 2587 2591 2594 2597 2599 2601 2609 2613 2618 2626 2633 2636 2638 2642 2703 2736 2762 2770 2786 2788 2793 2818 2820-2821 2833 2844 2846 2848 2985-2987 3008 3017 3163 3167 3170 3172-3173 3175 3178 3185 3189 3194 3218 3225 3251 3312 3323 3338-3339 3344 3349-3350 3361-3362 3365 3409 3414 3419 3421 3424 3438 3554-3555 3558 3584 3592 3595-3596 3740 3748-3749 3751 3761 3770 3801 3841 3846 3858 3861 3880 3884 3888-3890 3920 3922 3925-3926 3937 3945 3970 3972 3985-3986 3990 3996-3999 4071 4130-4131 4134 4138-4139 4160 4168 4316 4324-4325 4327 4337 4346 4377 4382 4417 4437 4443 4463 4465-4466 4496 4498 4501-4502 4513 4521 4546 4548 4561 4565-4566 4571-4575 4647 4706-4707 4710 4714-4715 4736 4750 4900-4901 4903 4913 4922 4953 5013 5032 5041 5072 5074 5077-5078 5089 5122 5124 5137 5142 5147-5152 5227 5283 5290-5291 5312 5321 5465 5471 5476-5477 5489 5498 5529 5534 5555 5589 5595 5616 5642 5648 5650 5653-5654 5665 5698 5700 5713 5718 5723-5727 5858-5859 5862 5888 5896 5899-5900 6041 6043 6047 6052-6053 6055 6065 6069 6072 6074 6089 6092 6105 6165 6188 6192 6194 6226 6230 6276-6277 6289-6290 6292-6294 6300-6303 6318 6379 6434 6438 6441 6475 6618-6619 6626 6629 6631 6634 6650 6653 6658 6670 6674 6707 6726 6768-6769 6794 6800 6805 6818 6820-6821 6850 6865 6880 7010 7014 7017 7040 7048-7049 7051 7193 7202 7205 7207 7210 7217 7229 7246 7250 7257 7311 7344-7346 7370 7376 7394 7396 7426 7429 7441 7447 7456 7527 7590 7593-7594 7616 7625 7628 7770-7771 7778 7780-7781 7783 7793 7802 7810 7826 7859 7912 7919-7920 7946 7952 7954 7957-7958 7973 7977 8002 8004 8017 8028 8030-8031 8103 8162 8166 8192 8201 8204 8206 8346 8348 8351 8356-8357 8359 8362 8369 8378 8381 8398 8402 8469 8488 8528 8530 8534 8545-8546 8548-8549 8578 8580-8581 8593-8594 8596 8603-8605 8607-8608 8739 8744-8745 8747 8761 8776 8779 8930 8937 8949 8959 8962 8969 8972 8974 8985 9039 9065 9072 9083 9098-9099 9109 9122 9174-9176 9184 9198}}
  {input 580 way_read_word_p5 {10 15 17 22 98-99 106-107 128 140 284 287 295 302 304 308 314 349-350 364-365 392 405 469 481 523 527 529 533-534 539 542-543 575 590 592-593 595-596 615-616 675 677 683 711 716 861 868-869 878 880-881 884 890 921 925-926 934 961 978 981 1001 1042 1045 1057 1103 1109-1110 1114 1117 1162 1166 1171-1172 1251 1253 1258 1287 1436 1456 1460 1497 1510 1516-1517 1563 1574 1584 1616 1618 1622 1633 1640 1666 1668 1675 1685 1690-1694 1745 1747 1768 1826 1829-1830 1834-1835 1863 2020 2023 2032-2033 2077-2078 2086 2088 2093 2096 2118 2159 2198 2209 2244 2251 2255 2262 2266-2270 2297 2318 2321 2324 2405 2410-2411 2432 2439 2446 2588 2596 2608 2612 2649 2653-2654 2664 2689 2706 2709 2726 2768 2773-2774 2785 2792 2831 2837-2838 2842-2843 2845 2847 2890 2894-2895 2899 2919-2920 2969 2973 2978-2979 2982 3015 3022 3165 3182 3184 3188 3230 3244-3245 3272 3285 3291 3304 3311 3346 3394 3396 3403 3413 3418 3420 3422-3423 3466 3469-3471 3473 3475-3476 3478-3479 3557 3562-3563 3591 3598 3743 3758 3764 3768 3804-3806 3814 3816 3824 3843 3848 3878 3887 3921 3944 3983 3989 3993-3995 4026 4045-4049 4051-4052 4054-4055 4133 4167 4174 4334 4336 4340 4380-4381 4390 4392 4396-4397 4400 4424 4454 4456-4457 4520 4532 4555 4559 4570 4602 4604 4622-4623 4625 4627-4628 4630 4697 4701 4709 4743 4893 4910 4912 4916 4957-4958 4966 4968 4972-4973 4976 4995 5000 5033 5073 5096 5131 5135 5141 5146 5171 5194 5198-5201 5203-5204 5206 5223-5224 5282 5285-5286 5319 5324 5479 5486 5488 5492 5533 5542 5544 5548-5549 5576 5672 5683 5707 5711 5717 5721-5722 5747 5756 5770 5774-5775 5779-5780 5861 5866-5867 5895 5902 6044 6062 6064 6068 6109-6110 6118 6128 6152 6168 6184 6224 6229 6241 6248 6274 6283 6287 6298-6299 6353 6375 6435 6437 6442-6443 6464 6471 6476 6620-6621 6628 6640-6641 6644 6681 6686 6694 6700-6701 6738 6741 6760 6802 6806 6817 6852 6869-6870 6874-6879 6929 6931-6932 7011 7018-7019 7047 7054 7197 7199 7204 7216 7220 7226 7261-7262 7272 7317 7323 7337 7378 7381-7382 7393 7428 7439 7445-7446 7450-7455 7498 7502-7503 7505 7507 7528 7586-7587 7589 7595 7623 7772-7773 7775 7790 7792 7796 7833 7837-7838 7853 7873 7893 7910 7969 8011 8015 8021-8022 8026-8027 8029 8083-8084 8086 8104 8163 8165 8170-8171 8366 8372 8409 8413-8414 8424 8428 8449 8475 8486 8495-8496 8533 8552 8591 8597-8598 8602 8606 8650 8654 8656-8657 8738 8742 8746 8768 8775 8932-8933 8935 8944-8945 8954 8998 9005 9008 9030 9032 9042 9045 9104 9106 9110 9121 9154 9156 9163 9169 9179-9183 9209}}
  {input 585 way_read_word_p5 {6 13-14 16 19-20 23 40-41 49 78-79 97 101 132 135 226 233 237 241 256 285 288 340 358 360 368 370 379 395 417 422-423 444 451 488 537-538 563 569 572 586 589 591 598-599 655 662 665 669 673 698-699 705 807 817 864 924 936-937 940-941 944 946 955 968 971 998-999 1020 1064 1099 1113 1139 1156 1165 1167-1169 1174-1175 1192 1230 1238 1241 1245 1249 1284 1378 1383 1385 1393 1454 1492 1500-1502 1512 1520 1531 1544 1547 1596 1598 1617 1679 1689 1715 1722 1742-1744 1748 1750 1769 1806-1807 1814 1817 1819 1821 1954 1959 1963 1965 1969 2016 2030 2036 2040 2076 2092 2107 2115 2120 2123 2136 2145 2172 2174 2216 2261 2265 2291 2310 2317 2319-2320 2323 2326-2327 2382-2383 2393 2397 2436 2537 2541 2560 2592 2606 2616 2652 2662 2668-2669 2672 2683 2696 2721 2748 2750 2769 2827 2841 2873-2874 2876 2884 2893 2896-2897 2900 2902 2958 2966 2968 2972 2977 2981 3002-3003 3009 3012 3106 3113 3117 3136 3168 3220 3228-3229 3237-3238 3240-3241 3248 3250 3275 3303 3326 3331 3368 3380 3407 3417 3443 3450 3455 3462 3472 3535 3538 3542 3545 3547 3549 3553 3588 3682 3687 3689 3691 3693 3697 3760 3796 3820-3821 3826 3835 3864 3879 3900 3902 3907 3979 4008 4019 4036 4038 4110-4111 4118 4121 4123 4125 4128-4129 4154-4155 4161 4164 4258 4261 4263 4265 4267 4269 4273 4288 4317 4320 4372 4387 4393 4402 4411 4427 4455 4476 4478 4483 4485 4569 4592 4595 4614-4615 4621 4624 4686-4687 4694 4696 4699-4700 4704 4730-4731 4737 4740 4834 4837 4839 4841 4843 4845 4849 4864 4896 4948 4956 4969 4978 4987 5003 5025 5031 5052 5054 5059 5107 5145 5160 5168 5177-5178 5188 5190 5197 5225 5233 5262-5263 5270 5273-5275 5277 5281 5306-5307 5313 5316 5410 5415 5417 5421 5425 5472 5524 5532 5545 5552 5554 5563 5579 5601 5606-5607 5628 5630 5635 5764 5766 5773 5776-5777 5782-5783 5800 5809 5839 5842 5846 5849-5850 5853 5857 5892 5986 5991 5993 5995 5997 6016 6045 6048 6100 6108 6115 6120 6124-6125 6130 6139 6155 6183 6204 6206 6211 6213 6297 6323 6329-6330 6346 6349-6352 6355-6356 6358-6359 6376-6377 6414 6425 6429 6433 6468 6562 6573 6577 6624 6638 6684-6685 6696 6704 6715 6728 6744 6753 6780 6782 6824 6859 6863 6873 6899 6911 6925-6928 6934 6953 6990-6991 6998 7001 7005 7009 7013 7145 7153 7214 7224 7260 7270 7276-7277 7280 7291 7299 7304 7307 7334 7356 7400 7435 7449 7475 7482 7484 7501 7504 7508 7510-7511 7566-7567 7574 7577 7581 7585 7610-7611 7617 7620 7714 7719 7721 7725 7729 7744 7776 7828 7836 7845-7846 7848 7852 7856 7858 7867 7880 7883 7905 7911 7932 7934 7939 7953 7976 8025 8051 8058 8063 8068 8070 8077-8081 8113 8150 8153 8157 8161 8199 8290 8297 8299 8301 8320 8349 8368 8404 8412 8422 8425 8429 8432 8434 8443 8456 8481 8508 8510 8529 8587 8601 8627 8634 8655 8659-8660 8662-8663 8681 8718-8719 8731 8741 8772 8871 8881 8928 8942 8948 8952 8989-8990 9000 9004 9035 9063 9128 9167 9173 9177-9178 9212}}
  {input 590 way_read_word_p5 {4 82 86-87 89-91 93-94 96 122-123 129 229 231-232 235 316 343 348 355 361 366-367 394 446 453 499 552 554 580 582 645 651-652 654 658 663-664 666-668 672 708 717 802 805 809 811 813 816 831 916 919 931 933 970 1002 1022 1027 1029 1050 1055 1076 1079 1128 1130 1136 1158 1193 1218 1222 1231 1234-1235 1239-1240 1242-1244 1248 1274-1275 1281 1293 1376 1381 1384 1387 1389 1392 1396 1402 1408 1414 1440 1468 1482 1504 1513 1518-1519 1522 1546 1569 1575 1603 1605 1626 1631 1653-1654 1704 1706 1716 1732 1734 1741 1777 1804-1805 1811 1816 1818 1820 1824-1825 1850-1851 1857 1860 1957-1958 1961 1964 1968 1990 2044 2068 2089 2094 2098 2151 2154 2179 2202 2280 2282 2288 2308 2353 2374 2386 2390 2392 2395-2396 2398 2400-2401 2426-2427 2433 2445 2530 2533 2535-2536 2539-2540 2545 2548 2644 2659 2665 2671 2674 2699 2712 2727 2755 2757 2802-2805 2823 2856 2867-2868 2879 2886 2929 2950 2955-2956 2959 2962-2963 2967 2970-2971 3104 3109 3111-3112 3115-3116 3120-3121 3124 3135 3142 3196 3210 3223 3234-3235 3246-3247 3259 3267 3274 3306 3324 3333 3434 3460 3463 3497 3522 3532-3534 3539 3543-3544 3546 3548 3550 3552 3578-3579 3585 3597 3680 3685-3686 3688 3692 3696 3706-3707 3718 3744 3772 3786 3799 3817 3822-3823 3850-3851 3882 3909 3930 3958 3975 4002 4020 4039 4101 4108-4109 4114-4115 4119-4120 4122 4124 4126 4232 4256 4260 4262 4264 4268 4272 4276 4282 4287 4294 4348 4362 4375 4398-4399 4426 4506 4533 4551 4584 4586 4612 4649 4657 4674 4683-4685 4690 4695 4698 4702 4705 4808 4832 4836 4838 4840 4844 4848 4858-4859 4863 4870 4924 4938 4951 4960 4971 4974-4975 5002 5028 5034 5061 5082 5087 5106 5110 5127 5154 5162 5172 5260-5261 5266-5267 5271-5272 5276 5279-5280 5325 5408 5413-5414 5416 5419-5420 5424 5428 5434 5446 5500 5514 5527 5539-5540 5550-5551 5578 5637 5658 5703 5736 5738 5801 5829-5830 5836 5838 5843 5847-5848 5851-5852 5854-5856 5882-5883 5889 5901 5984 5989 5996 6001 6004 6015 6076 6090 6112 6121 6126-6127 6154 6177 6186 6239 6312 6314 6340 6342 6385 6415 6418-6419 6422 6424 6426-6428 6430 6432 6458-6459 6465 6477 6565 6567-6569 6571 6576 6580 6592 6598 6676 6679 6697 6706 6731 6759 6787 6789 6810 6837 6888 6916 6918 6961 6988 6994-6995 6999-7000 7002-7004 7008 7034-7035 7041 7044 7138 7141 7143-7144 7147 7149 7152 7174 7200 7228 7252 7255 7266-7267 7273 7278-7279 7282 7306 7335 7338 7358 7363 7365 7386 7413 7464 7466 7492 7494-7495 7558 7563 7570 7575-7576 7578-7580 7584 7717 7720 7723-7724 7728 7743 7804 7843 7849 7854-7855 7882 7941 7967 7987-7989 8040 8042 8048 8130 8140 8142-8143 8147 8151-8152 8154-8156 8158 8186-8187 8193 8196 8293 8295 8304-8305 8308 8314 8326 8352 8380 8394 8407 8419 8421 8459 8472 8487 8515 8517 8543 8564 8583 8616 8628 8639 8644 8646 8653 8709-8710 8717 8722 8726 8729 8733 8736-8737 8762-8763 8769 8781 8864 8866 8869-8870 8872-8873 8875-8877 8980 8988 8992 9001 9006-9007 9010 9019 9027 9034 9066 9084 9086 9091 9114 9139 9142 9194 9200 9203-9204}}
  {input 595 way_read_word_p5 {8 52 69-70 75-77 81 83 88 92 95 141 200 218 224 230 236 240 243-244 246 250-251 255 258 262 324 330 357 426 460 462 474 479 491 496 519 521 546 564 583 642 650 653 657 659 670-671 741 776 792 800 804 806 808 812 820 822 826-827 834 838 879 892 899 906 913 942-943 1036 1059 1073 1077 1095 1097 1122 1140 1221 1226-1229 1233 1246-1247 1352 1380 1382 1388 1398 1403 1407 1410 1455 1476 1495 1505 1578 1614 1643 1648 1650 1667 1671 1673 1796 1798 1802-1803 1810 1815 1822-1823 1928 1952 1956 1960 1972 1978-1979 1983 2058 2071 2080 2082 2095 2122 2181 2190 2207 2219 2225-2226 2229-2230 2247 2274 2292 2370 2379-2381 2387 2391 2394 2469 2504 2520-2522 2528 2532 2534 2544 2550 2554-2555 2559 2562 2566 2620 2627-2628 2634 2647 2656 2658 2663 2670 2698 2730 2764 2778 2783 2795 2806 2858 2880 2916 2948-2949 2954 2957 2961 2974-2976 3096-3098 3108 3110 3127 3130-3131 3138 3183 3204 3232 3342 3354 3359 3363 3376 3382 3399 3401 3426 3432 3444 3524 3530-3531 3537 3551 3621 3656 3672-3674 3684 3699-3700 3702-3703 3711 3714 3759 3766 3779-3780 3793 3819 3876 3898 3916 3918 3935 3939 3947 3953-3954 3959 3971 3977 4010 4032 4040 4085 4098-4099 4106-4107 4113 4127 4197 4248-4250 4275 4278-4279 4283 4290 4335 4355-4356 4369 4388 4458 4492 4494 4511 4515 4523 4529 4547 4553 4596 4613 4616 4661 4676 4682 4691 4703 4773 4824-4826 4851-4852 4854-4855 4866 4911 4918 4931-4933 4945 4965 5068 5070 5091 5099 5109 5123 5129 5218 5236 5250-5251 5253-5254 5258-5259 5265 5278 5349 5384 5400 5402 5412 5430-5431 5435 5439 5442 5487 5507-5509 5521 5536 5610 5626 5644 5646 5663 5667 5675 5680 5699 5705 5748 5796 5812 5826 5834-5835 5837 5841 5960 5976-5978 5988 5990 5992 6000 6003 6006 6010-6011 6018 6022 6063 6084 6103 6119 6220 6222 6234 6243 6251 6256 6258 6261-6262 6279 6281 6306 6324 6370 6405-6406 6411-6413 6417 6423 6431 6501 6536 6553 6560 6564 6566 6572 6586-6587 6591 6594 6652 6660 6666 6688-6689 6702-6703 6730 6762 6815 6832 6834 6838 6855 6882 6890 6900 6978 6980-6981 6986-6987 6989 6993 7006-7007 7112 7128 7136 7140 7142 7148 7156 7158 7162-7163 7167 7170 7242 7264-7265 7374 7391 7403 7409-7410 7431 7433 7476 7562 7564-7565 7569 7571 7582-7583 7688 7704 7706 7712 7716 7718 7732 7734 7738-7739 7746 7750 7791 7812 7818 7831 7842 7914 7948 7950 7962 7979 7985-7986 8007 8009 8034 8052 8072 8116 8132 8138-8139 8141 8145-8146 8159-8160 8205 8229 8281-8282 8288 8294 8296 8300 8310 8315 8319 8322 8367 8387-8388 8401 8417 8430-8431 8458 8490 8524 8526 8538 8555 8560 8562 8566-8567 8585 8618 8647 8715-8716 8723 8727-8728 8730 8732 8734 8840 8868 8880 8883-8884 8887 8890-8891 8895 8902 8956 8970 8983 8994 9093 9119 9123 9136 9143 9155 9159 9186 9192}}
  {input 600 way_read_word_p5 {0 34-36 50 53 61-62 67 74 161 165 176 212 216-217 228 247 296 301 303 323 325-327 337 351 353 420 442 483 515 581 610-612 628-629 637-638 643 752 793-794 819 823 876 886-887 900-901 903 929 1018 1038 1044 1052-1054 1067 1091 1160 1186-1188 1204-1205 1213-1214 1220 1255 1317 1368-1370 1395 1399 1448 1452 1462-1463 1475 1477 1489 1503 1594 1612 1620 1624 1628 1635 1762-1763 1778 1780 1795 1809 1893 1944-1946 1971 1974-1975 1986 2031 2038 2051-2052 2054 2065 2081 2087 2091 2170 2188 2196 2205 2211 2243 2249 2312 2340 2354 2356-2357 2366 2371-2372 2378 2385 2399 2407 2440 2480 2547 2551 2600 2604 2607 2614-2615 2629-2631 2641 2655 2657 2660 2766 2776 2780-2782 2787 2801 2819 2825 2888 2914-2915 2932-2933 2983 3041 3045 3056 3080 3092 3123 3126 3174 3190-3191 3203 3205-3207 3217 3236 3243 3300 3322 3340 3348 3357-3358 3371 3377 3395 3461 3490-3492 3508-3509 3517-3518 3559 3617 3632 3668 3737 3750 3752 3756-3757 3767 3777 3781-3783 3807 3827 3924 3928 3932-3933 4066-4068 4075 4082 4084 4093-4094 4135 4193 4208 4244 4314 4326 4328 4332-4333 4338 4342-4343 4357-4359 4383 4459 4474 4500 4504 4508-4509 4642-4644 4651 4658 4660 4669-4670 4689 4711 4745 4764 4769 4784 4889 4902 4904 4908-4909 4914 4919 4934-4935 4959 4961 4967 4979 5035 5050 5076 5080 5084-5086 5104 5111 5192 5219-5220 5237 5245-5246 5323 5340 5345 5360 5401 5427 5466-5467 5478 5480 5484-5485 5494-5495 5505 5510-5511 5535 5543 5652 5656 5661 5794-5795 5813 5821-5822 5827-5828 5863 5921 5925 5936 6007 6056 6060 6070-6071 6083 6085 6087 6097 6111 6202 6228 6236 6238 6257 6275 6344 6371-6372 6386 6388-6389 6403-6404 6410 6439 6552 6554 6579 6582-6583 6636 6639 6646-6647 6659 6661-6663 6673 6778 6796 6798 6808 6812-6813 6819 6827 6833 6839 6851 6857 6946-6948 6964-6965 6973-6974 7077 7088 7129-7130 7155 7159 7208 7215 7222 7235-7238 7249 7271 7354 7372 7380 7388-7390 7395 7408 7427 7488 7493 7496 7522-7524 7538 7540-7541 7550 7555 7591 7624 7653 7664 7700 7705 7731 7735 7798-7799 7811 7813-7815 7825 7839 7841 7844 7851 7908 7930 7956 7965 7971 8003 8098-8099 8114 8117 8126 8131 8167 8240 8264 8276 8280 8292 8307 8311 8358 8374-8375 8389 8415 8420 8484 8506 8532 8540-8542 8547 8579 8676 8692 8701 8714 8721 8735 8801 8805 8856-8858 8886 8898 8936 8940-8941 8943 8963-8964 8966-8967 8977 9003 9100 9102 9112 9118 9131 9161}}
  {input 605 way_read_word_p5 {27 33 55 103 136 138 153 156 294 300 306 310-311 321 347 440 463 468 472-473 476-478 609 633 639 679 685 713 732 737 787-788 845 858 870 872 875 877 882-883 897 902 923 927 1003 1016 1048-1049 1179 1185 1189-1190 1195 1207 1307-1308 1313 1328 1361 1421 1435 1441 1446 1453 1458-1459 1473 1478-1479 1499 1523 1579 1615 1625 1629-1630 1755 1764 1766 1771 1781 1785 1789-1790 1831 1837 1864 1867 1889 1904 2009 2022 2024 2028-2029 2034 2039 2053 2055 2079 2168 2191 2200 2204 2206 2304 2309 2331 2337-2339 2341 2359 2365 2367 2413 2460 2465 2516 2573 2575 2595 2598 2605 2611 2625 2651 2675 2728 2731 2734 2744 2746 2767 2772 2917-2918 2930 2941-2942 2989 3019 3033 3035-3036 3089 3161-3162 3171 3176 3180-3181 3186 3201 3231 3352 3356 3467 3483 3489 3495 3511 3519 3565 3593 3609 3611-3612 3667 3725-3727 3745 3755 3762-3763 3803 3883 3896 3919 3929 3934 4059 4065 4069 4087 4089 4095 4141 4170 4172 4185 4187-4188 4243 4301 4303 4315 4319 4321 4323 4331 4339 4353 4379 4462 4472 4495 4505 4510 4618-4619 4641 4645 4663 4671 4717 4748 4761 4763 4768 4817 4819 4877 4879 4892 4895 4897 4899 4907 4915 4929 4955 5038 5048 5071 5081 5211 5217 5221-5222 5234 5239 5241 5247 5287 5293 5326 5337 5339 5344 5393 5453-5455 5468 5490-5491 5531 5608 5624 5647 5657 5660 5662 5787 5793 5797-5799 5815 5823 5869 5898 5913 5915-5916 5972 6029 6042 6049 6054 6059 6061 6066-6067 6081 6086 6187 6200 6223 6232-6233 6237 6363 6374 6393 6397-6398 6472-6473 6492 6497 6512 6547-6548 6627 6630 6632 6637 6642 6657 6683 6687 6763 6799 6804 6814 6939 6945 6950 6955 7015 7021 7068 7073 7121 7195 7206 7212-7213 7218-7219 7223 7233 7239 7259 7263 7283 7339 7352 7384-7385 7515 7521 7543 7549 7551 7597 7643-7644 7649 7699 7757 7769 7777 7782 7784 7788-7789 7794 7809 7835 7928 7951 7960 7964 7966 8069 8097 8100 8102 8107 8125 8200 8202-8203 8217 8220 8225 8273 8333 8345 8355 8360 8363-8365 8390-8391 8411 8494 8504 8536 8640 8667 8674-8675 8677 8693 8695 8697 8702 8743 8749 8782 8816 8911 8922 8934 8946-8947 8950-8951 8961 8965 8991 9011 9067 9082 9103 9108 9113 9116-9117}}
  {input 610 way_read_word_p5 {11 21 37 39 45 51 59-60 63 100 109 131 139 142 151-152 155 160 166 175 191 203 268-271 277 289 291 299 307 430 587 603 613-614 631 634-635 718 727 729 731 736 751 830 839 846-847 862-863 865 867 1000 1039 1163 1173 1209-1211 1215 1261 1283 1289-1290 1303 1305 1312 1318-1319 1327 1349 1355 1420 1422-1423 1432 1437 1443 1451 1576 1592 1739 1761 1765 1767 1783 1786 1788 1791 1828 1859 1881 1883-1884 1888 1894 1937 1939 1982 1993 1996-1999 2005 2011 2014-2015 2017 2019 2027 2035 2049 2075 2158 2201 2322 2355 2361-2364 2404 2442 2444 2447 2455 2457 2459 2464 2470 2479 2502 2513 2558 2574 2590 2593 2603 2610 2777 2891 2907 2913 2925 2931 2935 2943 2996 2999 3018 3020 3023 3040 3046-3047 3055 3091 3134 3148-3151 3164 3166 3169 3179 3187 3227 3320 3343 3353 3474 3484 3493 3507 3515-3516 3556 3587 3599 3607-3608 3616 3622 3644-3645 3647 3654 3659 3719 3721 3724 3733 3747 3886 4042-4043 4050 4053 4072 4077 4083 4090-4092 4132 4163 4175 4183-4184 4192 4198-4199 4201 4207 4219 4223-4224 4229-4230 4233 4235 4254 4286 4291 4295 4300 4302 4309 4312 4318 4449 4635 4646 4648 4666-4668 4708 4724 4727 4739 4754 4759-4760 4774-4775 4796-4797 4799 4805-4806 4809 4830 4862 4867 4871 4873 4876 4878 4885 4894 5030 5195 5202 5205 5207 5212 5229 5235 5242-5244 5284 5315 5322 5330 5350 5353 5375 5387 5395 5438 5440 5452 5461 5469-5470 5473 5475 5483 5771 5778 5805 5811 5817 5819 5891 5911-5912 5920 5926-5927 5947 5952 5958 5963 5969 6014 6023 6028 6030-6031 6037 6046 6051 6107 6182 6347 6369 6373 6387 6391 6394 6396 6399 6436 6445 6478 6487 6489 6491 6496 6502 6511 6539 6545 6605-6607 6616 6623 6625 6635 6643 6776 6809 6923 6933 6949 6951 6963 6967 6969-6972 6975 7043 7050 7052 7063 7065 7067 7072 7078 7087 7180-7183 7196 7201 7203 7211 7336 7342 7375 7499 7525 7547 7588 7626-7627 7630 7639 7641 7648 7654-7655 7663 7742 7751 7756 7758-7759 7765 7768 7774 7779 7787 7795 7918 7961 8082 8091 8101 8109 8115 8119 8122-8124 8127 8164 8173 8195 8215-8216 8219 8224 8230 8239 8267 8275 8318 8329 8334-8335 8353 8370-8371 8385 8527 8537 8651 8661 8673 8679 8703 8777 8780 8793 8795-8796 8800 8831 8837-8838 8908-8910 8923 8926-8927 8929 8931 8939 8987 9064 9070 9080 9210}}
  {input 615 way_read_word_p5 {18 28 130 134 143 167 169 186-189 192 197-198 201 219 221-222 227 254 259-260 263 265 280 504-505 520 570 594 604 621 627 636 676 692 694-695 707 710 719 722 728 739 742-743 745 762 764-765 767-768 770 773-774 779 781 797-798 814 829 835 841 844 853-854 860 1096 1146 1170 1180 1197 1203 1212 1252 1268 1270-1271 1286 1298 1302 1304 1315-1316 1321 1339-1341 1343-1344 1350-1351 1353 1371 1374 1379 1397 1406 1411 1415 1417 1427 1429-1430 1573 1656 1672 1729 1738 1746 1749 1756 1773 1779 1787 1844 1846-1847 1858 1862 1871 1874 1878-1880 1891-1892 1895 1897 1914-1917 1919-1920 1922 1925-1927 1929 1931 1949-1950 1987-1988 1991 2003 2008 2013 2150 2233 2296 2314-2315 2332 2344 2349 2420 2423 2435 2450 2456 2471 2473 2490-2493 2495-2496 2498 2501 2503 2505 2507 2523 2526 2531 2567 2569 2572 2579 2581-2582 2584 2589 2809 2881 2898 2901 2903 2921 2939-2940 2980 2998 3010-3011 3026 3030-3032 3043 3066-3067 3071 3074 3077-3079 3081 3083 3085 3099 3102 3107 3118 3139-3140 3143 3145 3153 3157-3158 3301-3302 3384 3448 3496 3501 3505 3572 3574-3575 3586 3590 3602 3606 3619-3620 3623-3625 3642-3643 3648 3650 3653 3657 3661 3675 3677-3678 3683 3701 3709-3710 3712 3715-3716 3731 3734 3741 3873 3877 3960-3961 3976 4033 4060 4073 4081 4145 4148 4150-4151 4162 4166 4178 4182 4195-4196 4218 4220-4221 4226 4231 4237 4251 4253 4259 4270 4277 4285 4292 4297 4307 4310 4453 4536-4537 4552 4600 4626 4631 4636 4653 4659 4721 4726 4738 4742 4749 4758 4771-4772 4776-4777 4794-4795 4800 4802 4807 4811 4813 4827 4829 4835 4846 4853 4861 4868 4881 4883 4886 4963 5029 5112-5113 5128 5176 5185 5300 5302-5303 5318 5334-5336 5347-5348 5351 5371-5373 5376 5378 5381-5382 5385 5389 5403 5405-5406 5411 5422 5429 5437 5443-5444 5447 5449 5459 5462 5464 5605 5688-5689 5704 5752 5754 5781 5788 5820 5860 5876 5878-5879 5890 5894 5903 5906 5910 5924 5929 5946 5948-5949 5951 5957 5959 5961 5965 5979 5981-5982 5987 6019-6020 6025 6035 6038 6040 6181 6280 6337 6354 6357 6364 6381 6395 6452 6455 6466-6467 6482 6488 6499 6503 6505 6522-6525 6527-6528 6530 6533-6535 6537 6558 6563 6590 6595 6599 6601 6604 6613 6758 6840-6841 6922 6930 6935 6940 6952 6957 7012 7028 7030-7031 7042 7046 7058 7062 7064 7075 7079 7081 7098-7101 7103-7104 7106 7109-7110 7113 7115 7131 7134 7166 7171 7175 7177 7189-7190 7417 7432 7480 7506 7516 7533 7539 7548 7604 7606-7607 7619 7622 7631 7634 7640 7651 7657 7674-7677 7679-7680 7682 7685-7687 7689 7691 7707 7709-7710 7715 7747-7748 7753 7763 7766 7992 8065 8074-8075 8092 8180 8182-8183 8194 8198 8227-8228 8231 8233 8250 8252-8253 8255-8256 8258 8261-8263 8265 8269 8283 8285-8286 8291 8309 8317 8323 8327 8332 8341 8569 8658 8680 8685 8691 8699-8700 8740 8771 8783 8786 8790-8792 8806-8807 8827 8843 8862 8878 8894 8900 8903 8905 8915 8917-8918 8920 8924-8925 9061-9062 9144 9160}}
  {input 620 way_read_word_p5 {1 113 116 118-119 146 150 163-164 168 190 194 199 205 214 220 238 245 253 266 273 275 278 421 568 577 617 625 689 706 720-721 726 740 744 763 766 769 771 775 777 790 795 799 803 810 821 832 836 843 849 851 855 993 997 1080-1081 1153 1201 1237 1265 1282 1296 1320 1338 1346-1347 1357 1366 1373 1390 1394 1405 1412-1413 1418 1425-1426 1507 1657 1751 1872 1896 1918 1923 1933 1947 1951 1955 1966 1970 1973 1981 1984 1989 2001-2002 2006-2007 2149 2232 2248 2298 2305 2345 2417 2422 2434 2438 2448 2454 2467-2468 2472 2494 2509 2518 2525 2542 2546 2549 2557 2563-2564 2571 2578 2583 2725 2808 2824 2908 2993 3014 3024-3025 3044 3048-3049 3068-3070 3072 3075 3100-3101 3122 3125 3133 3141 3146 3154-3155 3297 3385 3400 3457 3525 3569 3601 3649 3651 3655 3670 3676 3679 3694 3698 3717 3722-3723 3729-3730 3735 3811 3957 4024 4061 4102 4173 4177 4200 4222 4225 4227 4246 4252 4255 4274 4293 4298-4299 4305-4306 4311 4384 4534 4609 4637 4677-4678 4693 4753 4798 4801 4803 4822 4828 4831 4850 4857 4869 4874-4875 4882 4887 5269 5297 5314 5328-5329 5352 5370 5374 5377 5379 5383 5404 5407 5418 5426 5433 5445 5450-5451 5457-5458 5463 5685-5686 5730 5761 5873 5904-5905 5923 5928 5950 5954-5955 5974 5980 5983 5994 5998 6002 6005 6013 6026-6027 6033-6034 6264-6265 6328 6449 6454 6470 6486 6500 6504 6526 6541 6550 6555 6557 6574 6578 6581 6589 6596-6597 6609 6611 6614-6615 6691 6757 6856 6906 6913 7025 7056 7076 7080 7107 7111 7117 7126 7133 7139 7150 7154 7157 7165 7168 7172 7185-7187 7329 7333 7416 7489 7529 7537 7554 7601 7618 7632 7638 7652 7656 7678 7683 7693 7702 7726 7730 7733 7741 7749 7754 7761-7762 7767 7909 7984 7993 8008 8087 8105 8149 8177 8210 8214 8232 8251 8257 8284 8287 8302 8324-8325 8331 8337-8339 8342 8485 8568 8584 8632 8641 8668 8689 8756 8758-8759 8770 8774 8784-8785 8803-8804 8808-8809 8826 8828-8830 8832 8834-8835 8839 8841 8845 8854 8859 8861 8867 8874 8885 8893 8896 8899 8906 8919 9057 9138 9145}}
  {input 625 way_read_word_p5 {9 29 32 66 72-73 85 144-145 185 193 195 223 225 234 242 249 261 267 274 276 279 369 498 501 605 646 649 656 661 796 801 818 824-825 837 842 850 928 945 1078 1181 1232 1297 1337 1342 1345 1372 1375 1377 1386 1400-1401 1409 1419 1428 1431 1491 1794 1797 1808 1813 1841 1869 1873 1913 1921 1942 1948 1962 1976-1977 1994-1995 2004 2083 2097 2175 2224 2313 2373 2376-2377 2384 2389 2449 2489 2497 2499 2524 2527 2529 2538 2552-2553 2565 2570 2577 2751 2765 2850 2909 2912 2952-2953 2960 2965 3021 3065 3073 3094 3103 3114 3128-3129 3137 3147 3156 3159 3198 3219 3249 3327 3378 3381 3464 3526 3528-3529 3536 3540-3541 3600 3641 3646 3681 3690 3705 3732 3808-3809 3825 3903 3917 4041 4064 4100 4104-4105 4112 4117 4176 4217 4257 4266 4281 4289 4308 4350 4371 4401 4479 4493 4530 4578 4617 4640 4675 4688 4752 4793 4833 4842 4856 4865 4884 4947 4977 5055 5069 5105 5213 5252 5256-5257 5264 5369 5398 5409 5432 5441 5460 5502 5537 5553 5631 5645 5681 5768 5792 5810 5832-5833 5840 5844-5845 5945 5953 5985 6008-6009 6021 6036 6039 6099 6129 6207 6365 6402 6408-6409 6416 6421 6480-6481 6521 6529 6531 6556 6559 6570 6584-6585 6602-6603 6610 6982 6984-6985 6992 6997 7053 7057 7097 7102 7105 7132 7135 7137 7146 7160-7161 7173 7178-7179 7188 7191 7281 7359 7414 7458 7497 7517 7557 7561 7568 7573 7629 7633 7673 7681 7708 7711 7713 7722 7736-7737 7755 7764 7806 7840 7857 7949 8093 8133-8134 8136-8137 8144 8208-8209 8254 8259 8278 8289 8298 8306 8312-8313 8321 8330 8340 8343 8511 8565 8649 8672 8725 8753 8825 8833 8860 8863 8882 8889 8901 8907 8913-8914 8979 8995 9009 9141}}
  {input 630 way_read_word_p5 {48 68 80 248 257 318 339 352 447 461 475 490 497 502 584-585 608 624 644 647-648 660 761 833 840 852 894 915 1023 1037 1051 1066 1072 1074 1161 1182 1184 1216 1223-1225 1236 1470 1521 1599 1613 1627 1649 1698 1736 1758 1760 1776 1792 1800-1801 1812 1953 1985 2046 2067 2189 2218 2336 2352 2375 2388 2561 2580 2622 2643 2673 2800 2910 2946-2947 2964 3105 3233 3341 3355 3370 3486 3488 3504 3506 3520 3523 3527 3704 3713 3720 3774 3795 3931 3946 3952 4062 4070 4079-4080 4096 4103 4116 4245 4280 4296 4507 4522 4528 4655-4656 4679-4681 4692 4820-4821 4872 4926 5083 5098 5214 5216 5255 5268 5396 5448 5523 5611 5659 5674 5682 5769 5790 5808 5831 6017 6078 6113 6221 6235 6250 6345 6366 6368 6384 6407 6420 6561 6593 6612 6654 6675 6705 6783 6797 6811 6920 6942 6944 6960 6976 6979 6983 6996 7169 7230 7251 7373 7402 7520 7536 7552 7556 7560 7572 7745 7827 7935 7963 7978 7990 8094 8096 8112 8249 8382 8403 8416 8433 8525 8539 8554 8561 8610 8648 8706 8708 8712-8713 8720 8724 8865 8888 8897 8904 8916 8958 9087 9101 9137}}
  {input 635 way_read_word_p5 {30 42 46-47 84 180 182-183 213 215 264 346 606 622-623 626 756 759 772 789 922 1006 1177 1200 1202 1219 1335-1336 1363-1365 1416 1498 1642 1775 1924 1938 1940 1992 2074 2155 2203 2334 2346 2348 2350-2351 2368 2517 2568 2779 2794 2922 2926-2928 2944 3058 3095 3144 3307 3481 3494 3498 3500 3502-3503 3513 3594 3636 3639-3640 3652 3665-3666 3802 4074 4078 4211-4212 4214-4216 4228 4241 4378 4385 4638 4665 4746 4786 4788 4791-4792 4804 4818 4954 5226 5230-5232 5359 5364 5367-5368 5380 5530 5785 5802 5804 5806-5807 5818 5824 5939-5940 5942 5956 5973 5975 6024 6106 6378 6382-6383 6400 6519 6549 6600 6622 6766 6826 6954 6958-6959 6962 7095 7123-7125 7127 7176 7258 7387 7518 7534-7535 7703 7752 7834 7915 8089 8106 8110-8111 8148 8244 8246-8248 8260 8274 8277 8328 8670 8684 8688 8690 8707 8852 8855 8986 8993 9115 9130}}
  {input 640 way_read_word_p5 {38 44 54 57 149 157 178-179 184 196 206 209-211 239 315 427 600 618 630 714 725 733 735 738 746 754-755 758 760 778 782 785 791 1011 1176 1194 1196 1198-1199 1206 1301 1309 1311 1330-1332 1334 1348 1367 1404 1467 1582 1587 1683 1753 1770 1774 1885-1887 1899 1901 1906 1908 1910-1912 1934 2043 2163 2259 2328-2329 2342 2453 2463 2474-2477 2482-2484 2486-2488 2500 2510 2514-2515 2619 2650 2739 2835 2905 2924 2934 2937 3029 3038 3042 3050 3059-3060 3062-3064 3076 3086 3090 3132 3195 3226 3310 3315 3411 3477 3480 3510 3514 3613-3615 3618 3627-3629 3631 3634-3635 3638 3658 3662 3695 3742 3891 3987 4056 4086 4181 4189-4191 4194 4202-4205 4210 4234 4238 4247 4271 4284 4347 4563 4629 4632-4633 4650 4654 4751 4757 4765-4767 4770 4778-4781 4783 4787 4790 4810 4814 4847 4860 4888 4923 5139 5208 5228 5238 5333 5341-5343 5346 5354-5355 5357 5362-5363 5366 5386 5390 5436 5499 5614 5619 5715 5784 5814 5918 5922 5930-5933 5935 5938 5943-5944 5966 5970-5971 5999 6075 6190 6195 6291 6361 6380 6390 6474 6485 6493 6495 6514-6516 6518 6520 6532 6542 6546 6551 6682 6771 6867 6936-6937 6966 7061 7069 7071 7090-7092 7094 7096 7108 7118 7227 7347 7443 7526 7530 7532 7542 7545 7637 7645 7647 7661 7666-7668 7670-7672 7684 7694 7697-7698 7803 8118 8121 8207 8213 8222-8223 8226 8234-8236 8242-8243 8266 8270 8303 8316 8410 8491 8499 8595 8664 8678 8682 8686-8687 8797 8818 8820 8822-8824 8836 8849 8851 8955 9075}}
  {input 645 way_read_word_p5 {24 26 58 133 158-159 162 170-173 181 202 252 286 435 531 597 632 688 734 747-749 757 815 828 891 1107 1144 1178 1208 1264 1285 1295 1300 1310 1314 1322-1325 1333 1354 1358 1391 1438 1752 1754 1782 1840 1866 1877 1890 1898 1900 1903 1907 1930 1967 1980 2325 2330 2358 2360 2437 2461-2462 2466 2506 2543 2556 2904 2936 2938 2992 3013 3028 3037 3039 3051-3053 3082 3119 3160 3482 3512 3568 3589 3604-3605 3626 3637 3663 3708 3736 3771 4058 4088 4144 4165 4180 4213 4467 4634 4662 4664 4720 4741 4756 4789 4815 5043 5210 5240 5296 5317 5327 5332 5356 5365 5423 5786 5872 5908-5909 5917 5919 5962 6012 6360 6362 6392 6469 6479 6494 6498 6506-6509 6517 6538 6575 6588 6651 6968 7024 7045 7055 7070 7074 7082-7085 7093 7114 7151 7164 7192 7198 7509 7512 7514 7544 7546 7600 7621 7646 7650 7658-7660 7690 7727 7740 7923 8019 8085 8088 8176 8212 8221 8237 8245 8350 8379 8666 8694 8696 8698 8773 8778 8789 8798-8799 8802 8810-8813 8815 8819 8842 8846 8879 8892 9171 9208}}
  {input 650 way_read_word_p5 {2 12 56 112 117 148 154 207 588 602 690 696 709 724 730 783 856 1154 1164 1266-1267 1269 1272 1329 1359 1720 1730 1784 1842 1845 1848 1861 1876 1882 1905 1909 1935 2306 2316 2416 2419 2452 2458 2481 2485 2511 2872 2906 2994-2995 2997 3000 3057 3061 3458 3468 3570-3571 3573 3576 3610 4034 4044 4146-4147 4149 4152 4186 4209 4239 4610 4620 4722-4723 4728 4762 4785 5186 5298 5301 5304 5338 5361 5391 5762 5772 5789 5816 5874-5875 5877 5880 5893 5914 5937 5941 5967 6348 6448 6451 6453 6484 6543 6904 6914 6924 6938 7026 7029 7032 7060 7066 7089 7119 7490 7500 7602-7603 7605 7608 7636 7642 7669 7695 8056 8076 8090 8120 8178-8179 8181 8184 8197 8218 8241 8271 8344 8642 8752 8788 8821}}
  {input 655 way_read_word_p5 {3 114-115 120 147 177 204 208 561 578 691 693 723 753 780 784 1137 1155 1306 1356 1713 1740 1757 1799 1843 1875 1932 2307 2418 2421 2424 2508 2882 2892 3027 3034 3087-3088 3441 3459 3465 3485 3603 3633 3660 3664 4017 4035 4179 4236 4240 4593 4611 4673 4725 4755 4812 4816 5169 5193 5196 5299 5331 5388 5392 5745 5763 5907 5964 5968 6321 6338-6339 6401 6450 6456 6490 6513 6540 6941 7027 7059 7116 7473 7491 7635 7665 7692 7696 8049 8066-8067 8268 8272 8625 8652 8754-8755 8757 8760 8787 8794 8817 8847}}
  {input 660 way_read_word_p5 {65 579 641 1217 1299 1360 1731 1737 1936 2289 2333 2451 2512 2865 2883 2889 2951 3084 3521 4672 5187 5248-5249 5397 5825 6483 6544 6897 6915 6921 7120 7553 8073 8135 8211 8643 8669 8705 8711 8844 8848 9201}}
  {input 665 way_read_word_p5 {31 64 71 640 1941 1943 3487 3669 4057 4063 4639 4652 5209 5215 5394 5399 7559 7701 8128 8671 8704}}
  {input 670 way_read_word_p5 {25 174 601 607 620 750 1183 1326 1362 1759 1902 2335 2519 2911 3093 3630 3671 4076 4206 4242 4782 4823 5358 5791 6367 6510 6943 6956 7086 7122 7513 7519 7662 8095 8238 8279 8665 8853}}
  {input 675 way_read_word_p5 {786 1772 2478 3054 5934 8108 8814 8850}}
  {input 685 way_read_word_p5 {4097}}
  {input 690 way_read_word_p5 {2369 2945 6977}}
  {input 695 way_read_word_p5 {1793 8129}}
}
dict set part_port_budgets sfl_data_way {
  {input 1340 array_way_addr_fill {0-5 7}}
  {input 1350 array_way_addr_fill {6}}
  {input 980 array_way_addr_held {0-7}}
  {input 970 array_way_addr_p4 {0-7}}
  {input 1265 array_way_addr_p7 {0-7}}
  {input 985 array_way_select {2}}
  {input 1240 array_way_select {0}}
  {input 1340 array_way_select {1}}
  {input 1545 array_way_select {3}}
  {input 1550 array_way_select {4}}
  {input 140 array_way_sub_bank_select_p5 {}}
  {input 1270 array_way_word_fill {32 56 99 147 150 160 168 173 218 232 238 240 303 341 408 456 463 485 487-488}}
  {input 1275 array_way_word_fill {0 2 10 13 16-17 20-23 25 27-31 35-36 38-39 43-44 49-52 54 58 62 74-75 82-83 85-88 90-93 95-98 100 102-104 106 108 110-112 114 116-117 119-120 122 126-128 131 135 148 154 156-159 161 164-167 169-170 174-176 184 187-190 192 194 200-201 216 222 224-225 229-230 233-235 237 239 241-247 250 252 254-255 257-258 260-264 268 272-273 275 277-279 288-289 291 295-296 298 300-302 309 313-315 317-318 320 322 324-328 331-334 336 338 340 342-345 349-351 360 365-366 372 377 385 387 392 395 397-400 407 412 414 416 419 421-423 434 442 445 447-449 452 455 457-458 460 462 464 466 468 471 474 477-479 486 493 495 507 510 512 517 519 521 524-527 531 538-540 543-544 547 550-552 556 558 563 565-567}}
  {input 1280 array_way_word_fill {12 34 40 42 48 129 133 153 183 195 198-199 202 206 231 259 274 297 310-311 319 323 446 470 494 514 520 529 534 542 557 561}}
  {input 1285 array_way_word_fill {3 5 9 15 19 37 45 55 61 63 78 80-81 84 89 107 113 118 121 123-124 130 144-146 172 179-180 182 186 191 196 205 217 226 228 236 249 266 276 294 299 305 307 321 329-330 337 339 348 363 368-370 375 380 383-384 389-391 401 413 415 420 435 437 441 443 454 459 461 467 480-482 484 509 516 528 536-537 549 555 564}}
  {input 1290 array_way_word_fill {4 6 8 11 14 18 26 46 57 59 76 94 101 109 115 134 152 162-163 178 203 207 219 221 223 227 267 271 290 304 308 312 316 335 373 376 379 381 393 396 403 405 411 417 433 438-439 444 451 472 476 489-492 505-506 513 515 518 523 530 532 535 554 559-560 562}}
  {input 1295 array_way_word_fill {24 33 53 60 72 105 132 151 155 181 185 193 197 204 248 306 361-362 374 382 469 473 504 553}}
  {input 1300 array_way_word_fill {41 47 73 77 79 125 149 171 220 253 256 269-270 292 346-347 364 371 386 388 404 406 409-410 418 436 440 453 465 475 483 508 546 548}}
  {input 1305 array_way_word_fill {1 7 402 450 511 533}}
  {input 1310 array_way_word_fill {177 251 265 293 367 378 432 522 541 545}}
  {input 1325 array_way_word_fill {394}}
  {input 1365 array_way_word_fill {142}}
  {input 1385 array_way_word_fill {214 286 358 430}}
  {input 1395 array_way_word_fill {574}}
  {input 1405 array_way_word_fill {70 502}}
  {input 1420 array_way_word_fill {140-141 284}}
  {input 1425 array_way_word_fill {210}}
  {input 1430 array_way_word_fill {136 138-139}}
  {input 1435 array_way_word_fill {66 69 282 285 496 498 500 568}}
  {input 1440 array_way_word_fill {352 355 497}}
  {input 1445 array_way_word_fill {137 354 357}}
  {input 1450 array_way_word_fill {67 212 425 569}}
  {input 1455 array_way_word_fill {68 208-209 213 280 356 424 426 499 571}}
  {input 1460 array_way_word_fill {64 428-429}}
  {input 1465 array_way_word_fill {65 211 283 501 570}}
  {input 1470 array_way_word_fill {281 353 572-573}}
  {input 1485 array_way_word_fill {427}}
  {input 1495 array_way_word_fill {143}}
  {input 1510 array_way_word_fill {503}}
  {input 1515 array_way_word_fill {287}}
  {input 1525 array_way_word_fill {215}}
  {input 1535 array_way_word_fill {71 359 575}}
  {input 1550 array_way_word_fill {431}}
  {input 970 array_way_word_held {0-575}}
  {input 955 array_way_word_p7 {0-575}}
  {output 1310 way_array_word_p5 {174}}
  {output 1315 way_array_word_p5 {31}}
  {output 1325 way_array_word_p5 {3 65 208 561}}
  {output 1330 way_array_word_p5 {115 117 120 147 154 177 204}}
  {output 1335 way_array_word_p5 {2 12 56 112 114 133 148 181 207}}
  {output 1340 way_array_word_p5 {24 26 54 149 157-158 162 170-173 202 239 252 315 531}}
  {output 1345 way_array_word_p5 {25 42 44 159 178-180 182-184 196 206 210 215 435}}
  {output 1350 way_array_word_p5 {30 46-47 64 213 264 346 490}}
  {output 1355 way_array_word_p5 {9 32 48 71-73 84 225 248 257 276 318 339 369 447 461 475}}
  {output 1360 way_array_word_p5 {29 80 85 144-145 185 193 195 214 220 223 234 242 249 261 266-267 279}}
  {output 1365 way_array_word_p5 {1 113 130 150 164 168 190 199 205 221 238 245 253 260 273-275 421 504-505 520 568}}
  {output 1370 way_array_word_p5 {18 21 28 45 51 60 100 116 118-119 131 134 143 146 151-152 163 167 169 186-189 191-192 194 197-198 201 203 219 222 227 254 259 263 265 277-278 280}}
  {output 1375 way_array_word_p5 {11 27 33 37 55 57-59 63 109 138 153 155 160 166 175 209 211 268-271 286 289 291 299 307 430 463 473}}
  {output 1380 way_array_word_p5 {38 61-62 103 156 161 212 294 296 300-301 306 311 321 347 351 427 440 468 472 476-478}}
  {output 1385 way_array_word_p5 {8 34-36 50 52-53 67-68 165 176 216-218 243 247 303 310 323 325-327 337 353 442 460 462 483 491 496-497 515}}
  {output 1390 way_array_word_p5 {66 69-70 74-77 81 83 87 94-95 141 200 224 228 230 236 240 244 246 250-251 255 258 262 316 324 330 343 352 366 426 474 479 498 501-502 519 521 546 564}}
  {output 1395 way_array_word_p5 {4 6 41 49 78-79 82 86 88 90-92 96 122-123 129 229 231-233 235 241 340 355 361 367 370 394 423 446 451 453 552 554}}
  {output 1400 way_array_word_p5 {13-16 19-20 22-23 40 89 93 97 132 226 237 256 285 288 302 348 358 360 364-365 368 379 392 395 417 422 444 488 523 527 537 563 570}}
  {output 1405 way_array_word_p5 {10 17 39 98-99 101 106-107 135 140 142 284 287 292 304-305 308 345 349-350 405 424 466 469-470 481 514 516 533-534 538-543}}
  {output 1410 way_array_word_p5 {43 102 105 128 136-137 139 281-283 290 293 295 298 309 314 317 322 329 332 334 338 371 432-434 458 464 482 484-485 489 517 529 532 544}}
  {output 1415 way_array_word_p5 {0 5 104 110-111 121 297 319 331 342 359 363 437 441 443 448 450 457 459 467 471 480 492 494 518 530 535-536 545 547 553 556 558 567}}
  {output 1420 way_array_word_p5 {108 126 313 320 328 333 335 341 354 356 362 373 418 420 436 438-439 445 449 455 486-487 493 503 548-550 559}}
  {output 1425 way_array_word_p5 {7 127 272 336 344 357 374 382 452 454 508 511-512 551 555 560 565-566}}
  {output 1430 way_array_word_p5 {124-125 375 380 383 387 397 408 412 415-416 465 499-500 506-507 509 513 522 528 569 572 575}}
  {output 1435 way_array_word_p5 {312 385 391 404 407 411 425 431 510 524-526 562}}
  {output 1440 way_array_word_p5 {381 384 388-390 399 402 410 414}}
  {output 1445 way_array_word_p5 {386 400 428-429 573}}
  {output 1450 way_array_word_p5 {378 409}}
  {output 1455 way_array_word_p5 {377 393 398 401 456 495 557 574}}
  {output 1460 way_array_word_p5 {372}}
  {output 1465 way_array_word_p5 {376 403 413 419}}
  {output 1470 way_array_word_p5 {396 406 571}}
}
dict set part_port_budgets sfl_data_write {
  {input 790 read_write_line_p6 {141-142 185 187-191 256}}
  {input 795 read_write_line_p6 {138 143-146 153 156-157 159-161 170-171 174-176 209-210 217 225 232 234 239-240 247-248 251 398 402 405 410 413 415-416 428 432 436 439 444 447 462 468-469 472-473 475-485 487 490-491 500 508 516-519}}
  {input 800 read_write_line_p6 {136 140 149-151 158 162 165 168-169 172-173 177-178 182-184 186 192 194-204 206-208 211-213 219 221 223 226 228-231 233 236-238 241-242 250 257 259 261 263 392-393 395-397 400-401 403-404 407-409 411-412 414 418 422 426 430 433-435 438 443 446 449-450 453 456 459-461 464 467 470-471 474 486 488-489 492-496 504 506-507 512-515}}
  {input 805 read_write_line_p6 {147 164 193 218 394 419}}
  {input 815 read_write_line_p6 {54 62 92 311-312}}
  {input 820 read_write_line_p6 {10-11 16-17 20 23-25 28 31-36 39-40 42-44 46-52 55-56 59 63-64 71 76 80 82-83 85 87 90-91 93-98 102-106 110-112 114 118 122 126-128 131 133 135 215-216 222 224 244-246 249 252-255 262 270 274 279-281 285-288 292 296 300 302-304 308-310 318-320 324-327 330-331 333-334 337-338 340 343-353 360 366 376 378-379 381 384 417 420 423-424 427 431 440 448 465-466 502-503}}
  {input 825 read_write_line_p6 {8 14 21-22 26 30 38 41 60 65-67 69 73 77 79 81 84 86 88-89 100-101 107 109 113 115 117 119 123 129-130 139 148 166-167 180 214 220 235 243 258 260 265-267 271 273 278 282 284 291 293-295 298 301 305-307 315 317 321 329 332 339 341-342 354-358 362 369-371 375 377 380 383 385 387 389 391 406 437 442 451 454-455 457-458 497-499}}
  {input 830 read_write_line_p6 {152 154}}
  {input 840 read_write_line_p6 {323 368}}
  {input 845 read_write_line_p6 {13 27 29 37 45 53 58 61 70 72 108 116 120-121 124-125 155 269 272 275 277 299 316 322 328 336 359 363 367 372 374 382 390 421 429 452 505 510-511}}
  {input 850 read_write_line_p6 {12 19 68 74-75 78 99 132 163 205 227 264 268 276 290 297 314 361 386 388 425 463}}
  {input 855 read_write_line_p6 {2}}
  {input 865 read_write_line_p6 {5-6 18 181 445}}
  {input 870 read_write_line_p6 {0 3 15 179 289 364-365 373 399 441}}
  {input 875 read_write_line_p6 {57 137 509}}
  {input 880 read_write_line_p6 {4 7}}
  {input 885 read_write_line_p6 {501}}
  {input 895 read_write_line_p6 {9 283 313 335}}
  {input 915 read_write_line_p6 {1}}
  {input 920 read_write_line_p6 {134}}
  {input 940 read_write_stage_p6 {12}}
  {input 1020 read_write_stage_p6 {0-11}}
  {output 1310 write_access_stage_p7 {4-11}}
  {output 1585 write_access_stage_p7 {12}}
  {output 1640 write_access_stage_p7 {1}}
  {output 1650 write_access_stage_p7 {2-3}}
  {output 1655 write_access_stage_p7 {0}}
  {output 1025 write_way_word_p7 {0-575}}
}
# END GENERATED PART BUDGETS sfl_data_array
# BEGIN GENERATED PART BUDGETS sfl_axi_master
# Written by syn/port_budget.py --parent sfl_axi_master from the synthesized port timing
# of its parts and its own budgets above, with 100 ps of route between parts.
dict set part_port_budgets sfl_axi_reader {
  {output 560 axi_araddr {0-47}}
  {output 560 axi_arburst {0-1}}
  {output 560 axi_arcache {0-3}}
  {output 560 axi_arid {0-5}}
  {output 560 axi_arlen {0-7}}
  {output 560 axi_arprot {0-2}}
  {input 560 axi_arready {}}
  {output 560 axi_arsize {0-2}}
  {output 560 axi_arvalid {}}
  {output 1035 axi_mshr_accept_tag {5}}
  {output 1045 axi_mshr_accept_tag {4}}
  {output 1055 axi_mshr_accept_tag {2-3}}
  {output 1065 axi_mshr_accept_tag {0-1}}
  {output 1000 axi_mshr_accept_valid {}}
  {output 810 axi_mshr_read_req_ready {}}
  {output 810 axi_mshr_read_rsp {9-121 123-203 212-214 217-218 220-222 224-225 227-230 232-233 235-236 239-254 264-265 269-274 276-280 282-283 285-288 290-291 293-294 297-298 300-301 305 310-311 314-320 323-326 329-330 332-343 347-348 352-354 356-357 360-362 365 370-371 374-375 377-381 384-390 392-394 399-400 403-407 412 415-417 419-422 424-427 430-435 438-440 443-445 448 451-454 456 459-473 476-477 484 486-488 491-493 496 501-504 507-517}}
  {output 815 axi_mshr_read_rsp {1-8 204-211 215-216 219 223 226 231 234 237-238 255-263 266-268 275 281 284 289 292 295-296 299 302-304 306-309 312-313 321-322 327-328 331 344-346 349-351 355 358-359 363-364 366-369 372-373 382-383 391 395-398 401-402 410-411 413-414 428-429 436-437 441-442 446-447 449-450 455 457-458 474-475 478-483 489-490 497-500 506 518-519}}
  {output 820 axi_mshr_read_rsp {376 408-409 418 423 485 494-495 505}}
  {output 840 axi_mshr_read_rsp {122 520}}
  {output 850 axi_mshr_read_rsp {0}}
  {output 1320 axi_mshr_read_rsp {526}}
  {output 1360 axi_mshr_read_rsp {525}}
  {output 1370 axi_mshr_read_rsp {523}}
  {output 1385 axi_mshr_read_rsp {521}}
  {output 1390 axi_mshr_read_rsp {524}}
  {output 1395 axi_mshr_read_rsp {522}}
  {output 1390 axi_mshr_read_rsp_valid {}}
  {input 560 axi_rdata {0-511}}
  {output 900 axi_read_err_event {44-83}}
  {output 920 axi_read_err_event {86}}
  {output 930 axi_read_err_event {43 84}}
  {output 940 axi_read_err_event {8-9}}
  {output 945 axi_read_err_event {16-21}}
  {output 1020 axi_read_err_event {0-4 6-7 10-15 22-42 85 87-89}}
  {output 1025 axi_read_err_event {5}}
  {input 560 axi_rid {0-5}}
  {input 560 axi_rlast {}}
  {output 560 axi_rready {}}
  {input 560 axi_rresp {0-1}}
  {input 560 axi_ruser {0-7}}
  {input 560 axi_rvalid {}}
  {input 1155 mshr_axi_read_req {0-8 10-16 18-19 21-24 26-29 31-40}}
  {input 1160 mshr_axi_read_req {41-42 44-46}}
  {input 1165 mshr_axi_read_req {9 17 20 25 30 43 47}}
  {input 885 mshr_axi_read_req_valid {}}
  {input 1555 mshr_axi_read_rsp_ready {}}
}
dict set part_port_budgets sfl_axi_writer {
  {output 560 axi_awaddr {0-47}}
  {output 560 axi_awburst {0-1}}
  {output 560 axi_awcache {0-3}}
  {output 560 axi_awid {0-5}}
  {output 560 axi_awlen {0-7}}
  {output 560 axi_awprot {0-2}}
  {input 560 axi_awready {}}
  {output 560 axi_awsize {0-2}}
  {output 560 axi_awvalid {}}
  {input 560 axi_bid {0-5}}
  {output 560 axi_bready {}}
  {input 560 axi_bresp {0-1}}
  {input 560 axi_bvalid {}}
  {output 795 axi_wbb_write_req_ready {}}
  {output 1025 axi_wbb_write_rsp {0}}
  {output 1220 axi_wbb_write_rsp {2 4}}
  {output 1225 axi_wbb_write_rsp {3}}
  {output 1230 axi_wbb_write_rsp {5}}
  {output 1235 axi_wbb_write_rsp {6}}
  {output 1255 axi_wbb_write_rsp {1}}
  {output 1220 axi_wbb_write_rsp_valid {}}
  {output 560 axi_wdata {0-511}}
  {output 560 axi_wlast {}}
  {input 560 axi_wready {}}
  {output 910 axi_write_err_event {45-83}}
  {output 930 axi_write_err_event {85}}
  {output 935 axi_write_err_event {8-9}}
  {output 940 axi_write_err_event {43-44 84}}
  {output 945 axi_write_err_event {16-21}}
  {output 1020 axi_write_err_event {0-7 10-15 22-42 86-89}}
  {output 560 axi_wstrb {0-63}}
  {output 560 axi_wuser {0-7}}
  {output 560 axi_wvalid {}}
  {input 760 wbb_axi_write_req {584 589 591-594 609 613 625}}
  {input 765 wbb_axi_write_req {585-588 590 595-608 610-612 614-624}}
  {input 800 wbb_axi_write_req {0-583}}
  {input 960 wbb_axi_write_req {626-630}}
  {input 965 wbb_axi_write_req {631}}
  {input 545 wbb_axi_write_req_valid {}}
}
# END GENERATED PART BUDGETS sfl_axi_master
# END PART BUDGETS

set design [current_design]

# PART TOPS
# A part of a large unit takes the budgets of its own generated block.
set design_budgets {}
set design_budgeted 0
if { [dict exists $unit_port_budgets $design] } {
  set design_budgets [dict get $unit_port_budgets $design]
  set design_budgeted 1
} elseif { [dict exists $part_port_budgets $design] } {
  set design_budgets [dict get $part_port_budgets $design]
  set design_budgeted 1
}

# A unit laid out as its own top has its own clock tree, while its
# neighbours' flops sit on the same balanced tree as its own. Its port delays
# are therefore taken from the clock at one of its flops, so that the
# insertion delay of its tree is not counted as a hold margin on the inputs
# or as lost time on the outputs.
set reference_args {}
if { $design_budgeted } {
  set reference_args [list -reference_pin [lindex [all_registers -clock_pins] 0]]
}

set_input_delay -clock $clk_name -max $input_max {*}$reference_args $data_inputs
set_input_delay -clock $clk_name -min $input_min {*}$reference_args $data_inputs
set_output_delay -clock $clk_name -max $output_max {*}$reference_args [all_outputs]
set_output_delay -clock $clk_name -min $output_min {*}$reference_args [all_outputs]

# UNIT PORT BUDGETS
# A unit laid out as its own top meets other units, not the neighbour blocks,
# on most of its ports. Those ports get a share of the period taken from the
# synthesized timing of both sides, so that the driver's output delay, the
# route and the receiver's input delay add up to the period. The earliest
# input is still a flop's clock-to-output with no logic, and every driver in
# the slice must hold its output that long, so both minimum budgets are 35 ps.
# The slice's own ports keep the budgets above.
set unit_input_min 35
set unit_output_min -35

# A budget bit that is not a port of the top, or is a port of the other
# direction, was budgeted from other RTL. It stops a layout (make pnr sets
# SFL_BUDGET_CHECK to strict), and is counted in any other run, because a
# synthesis for port timing or a netlist is made before its budgets are.
set budgeted_bits 0
set unmatched {}
foreach budget $design_budgets {
  lassign $budget direction delay bus bits
  set names {}
  if { $bits == "" } {
    lappend names $bus
  }
  foreach run $bits {
    lassign [split $run -] first last
    if { $last == "" } {
      set last $first
    }
    for { set bit $first } { $bit <= $last } { incr bit } {
      lappend names "$bus\[$bit\]"
    }
  }
  set ports {}
  foreach name $names {
    set port [get_ports -quiet $name]
    if { [llength $port] == 1 && [get_property $port direction] == $direction } {
      lappend ports $port
    } else {
      lappend unmatched "$direction $name"
    }
  }
  if { [llength $ports] == 0 } {
    continue
  }
  incr budgeted_bits [llength $ports]
  if { $direction == "input" } {
    set_input_delay -clock $clk_name -max $delay {*}$reference_args $ports
    set_input_delay -clock $clk_name -min $unit_input_min {*}$reference_args $ports
  } else {
    set_output_delay -clock $clk_name -max $delay {*}$reference_args $ports
    set_output_delay -clock $clk_name -min $unit_output_min {*}$reference_args $ports
  }
}
if { $design_budgeted } {
  puts "port budgets of $design: $budgeted_bits bits set,\
    [llength $unmatched] not matched"
}
if { [llength $unmatched] > 0 } {
  set message "[llength $unmatched] budget bits of $design match no port of that\
    direction, regenerate the budgets (first: [lrange $unmatched 0 4])"
  if { [info exists ::env(SFL_BUDGET_CHECK)] && $::env(SFL_BUDGET_CHECK) == "strict" } {
    error $message
  }
  puts "WARNING: $message"
}

# rst_n carries the same budgets as the other inputs and is timed after
# placement, when the reset tree is buffered. Before that the synthesis
# report and the early layout stages turn recovery and removal checks off,
# so the reset reaches only data pins there.

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
